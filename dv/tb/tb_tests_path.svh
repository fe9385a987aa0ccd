// Arbitration, translation and data-path tests

class tb_tests_path extends tb_tests;
  bit feeding;
  bit watching;
  int least_backlog;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "wrr_classes": t_wrr_classes();
      "rr_sqs": t_rr_sqs();
      "rate_limit": t_rate_limit();
      "ats_inval_dma": t_ats_inval_dma(0);
      "ats_inval_stall": t_ats_inval_dma(1);
      "ats_inval_range": t_ats_inval_range();
      "ats_own_sets": t_ats_own_sets(16, 8);
      "ats_own_sets_qd1": t_ats_own_sets(1, 128);
      "write_128k_mrrs128": t_write_128k_mrrs128();
      "prp_mps": t_prp_mps();
      default: found = 0;
    endcase
  endtask

  // Short host round trip and a fast back end, each SQ on its own CQ, so that the function's
  // tracker credits rather than the fetch limit or a CQ gate the grants
  task arbiter_bound(int nsq, int ams);
    knobs.host_rt = 40;
    knobs.host_rt_jitter = 8;
    knobs.be_latency = 2;
    host.enable(0, 32, 32, 0, ams);
    for (int q = 1; q <= nsq; q++) host.create_cq(0, q, 256, 1, 0);
  endtask

  function void show_share(string what, int got, real share);
    tb_info($sformatf(
            "%s: %0d commands, share %0.1f, deviation %0.2f%%",
            what,
            got,
            share,
            100.0 * (real'(got) - share) / share
            ));
  endfunction

  function void check_share(string what, int got, real share, real tolerance);
    real dev = (real'(got) - share) / share;
    tb_check(dev <= tolerance && dev >= -tolerance, $sformatf(
             "%s: %0d commands against a share of %0.1f", what, got, share));
  endfunction

  // Wait until the back end has seen this many I/O commands
  task wait_dispatched(int count, int limit);
    longint unsigned start = cyc;
    while (env.be.cmd_func_log.size() < count) begin
      cycles(16);
      if (cyc - start > limit)
        tb_fail(
            $sformatf(
            "%0d of %0d commands dispatched in %0d cycles", env.be.cmd_func_log.size(), count, limit
            ));
    end
  endtask

  // Fetch reads of f on TX, by host SQID, from the request log
  function int fetch_sq(int f, longint unsigned addr);
    foreach (host.fns[f].sqs[q]) begin
      host_sq sq = host.fns[f].sqs[q];
      if (addr >= sq.base && addr < sq.base + longint'(sq.entries) * 64) return q;
    end
    return -1;
  endfunction

  // Keep an SQ written ahead with flush commands, one doorbell per batch
  task feed_batches(int f, int sqid, int batch);
    host_sq sq = host.fns[f].sqs[sqid];
    while (feeding) begin
      int room = (sq.head - sq.tail - 1 + sq.entries) % sq.entries;
      if (room >= batch) begin
        for (int i = 0; i < batch; i++) host.submit(host.flush_cmd(f, sqid), 0);
        host.ring_sq(f, sqid);
      end else begin
        cycles(8);
      end
    end
  endtask

  function void start_batches(int f, int first, int last, int batch);
    feeding = 1;
    for (int q = first; q <= last; q++) begin
      automatic int sqid = q;
      fork
        feed_batches(f, sqid, batch);
      join_none
    end
  endfunction

  // Smallest number of doorbelled SQEs not yet fetched, over SQs first to last
  task watch_backlog(int f, int first, int last);
    least_backlog = 1 << 30;
    while (watching) begin
      for (int q = first; q <= last; q++) begin
        host_sq sq = host.fns[f].sqs[q];
        int ahead = (sq.doorbelled - sq.fetch_ptr + sq.entries) % sq.entries;
        if (ahead < least_backlog) least_backlog = ahead;
      end
      cycles(4);
    end
  endtask

  // Fetches that drained an SQ of f, summed over SQs first to last
  function int drained_count(int f, int first, int last);
    int n = 0;
    for (int q = first; q <= last; q++) n += host.fns[f].sqs[q].empty_count;
    return n;
  endfunction

  function void check_backlogged(string what, int f, int first, int last, int drained_before);
    tb_info($sformatf("%s: at least %0d SQEs doorbelled ahead of the fetch in every SQ", what,
                      least_backlog));
    for (int q = first; q <= last; q++)
    tb_info($sformatf("%s: SQ %0d drained %0d times, last at cycle %0d", what, q,
                      host.fns[f].sqs[q].empty_count, host.fns[f].sqs[q].empty_cycle));
    tb_check(drained_count(f, first, last) == drained_before && least_backlog > 0, $sformatf(
             "%s: an SQ ran empty inside the measured window, so the shares are not the arbiter's",
             what));
  endfunction

  // Weighted round robin with urgent class: class shares follow the WRR weights, and an urgent
  // command is fetched ahead of every other class
  task t_wrr_classes();
    int weight[4] = '{0, 32, 16, 8};
    int skip = 600;
    int window = 3000;
    int counts[4] = '{0, 0, 0, 0};
    int weight_sum = 56;
    longint idle_latency = 0;
    int passed = 0;
    int bursts = 0;
    int drained;
    env.be.apb_write(16'h1008, {8'h0, 8'(weight[3] - 1), 8'(weight[2] - 1), 8'(weight[1] - 1)});
    env.be.apb_write(16'h1004, {13'h0, 3'd3, 12'h0, 4'd1});
    arbiter_bound(7, 1);
    // SQs 1 and 2 high, 3 and 4 medium, 5 and 6 low, 7 urgent
    for (int q = 1; q <= 6; q++) host.create_sq(0, q, 256, q, (q + 1) / 2);
    host.create_sq(0, 7, 64, 7, 0);

    // Urgent fetch latency with the function idle
    for (int i = 0; i < 4; i++) begin
      host_cmd c = host.flush_cmd(0, 7);
      host.submit(c);
      host.wait_done(c, 20000);
      if (c.fetch_mrd_cycle - c.db_cycle > idle_latency)
        idle_latency = c.fetch_mrd_cycle - c.db_cycle;
    end
    tb_info($sformatf("wrr_classes: urgent doorbell to fetch %0d cycles when idle", idle_latency));

    // Every class SQ is written ahead in batches of 32 and topped up before it can drain, so
    // the classes stay backlogged and the arbiter alone sets the shares
    env.be.cmd_func_log.delete();
    env.be.cmd_sq_log.delete();
    start_batches(0, 1, 6, 32);
    wait_dispatched(skip / 2, 400000);
    drained = drained_count(0, 1, 6);
    watching = 1;
    fork
      watch_backlog(0, 1, 6);
    join_none
    wait_dispatched(skip, 400000);
    env.pcie.log_requests = 1;

    // Urgent bursts during the measured window
    while (env.be.cmd_func_log.size() < skip + window) begin
      host_cmd burst[$];
      int first_req;
      longint db;
      longint urgent_mrd;
      cycles(int'(rng.range(600, 1500)));
      first_req = env.pcie.req_log.size();
      for (int i = 0; i < 8; i++) begin
        host_cmd c = host.flush_cmd(0, 7);
        host.submit(c, i == 7);
        burst.push_back(c);
      end
      foreach (burst[i]) host.wait_done(burst[i], 50000);
      db = burst[0].db_cycle;
      urgent_mrd = burst[0].fetch_mrd_cycle;
      for (int i = first_req; i < env.pcie.req_log.size(); i++) begin
        tx_req_t r = env.pcie.req_log[i];
        int q;
        if (r.write || r.func != 0) continue;
        q = fetch_sq(0, r.addr);
        if (q >= 1 && q <= 6 && r.sop_cycle > db + idle_latency + 16 && r.sop_cycle < urgent_mrd)
          passed++;
      end
      tb_info($sformatf(
              "wrr_classes: urgent burst fetched %0d cycles after its doorbell", urgent_mrd - db));
      bursts++;
      env.pcie.req_log.delete();
    end
    watching = 0;
    check_backlogged("wrr_classes", 0, 1, 6, drained);
    feeding = 0;
    env.pcie.log_requests = 0;

    for (int i = skip; i < skip + window; i++) begin
      int q = env.be.cmd_sq_log[i];
      if (q >= 1 && q <= 6) counts[(q+1)/2]++;
    end
    tb_info($sformatf(
            "wrr_classes: %0d other-class fetches passed %0d urgent bursts", passed, bursts));
    begin
      int classes = counts[1] + counts[2] + counts[3];
      string names[4] = '{"urgent", "high", "medium", "low"};
      for (int k = 1; k <= 3; k++)
      show_share($sformatf("wrr_classes: %s class, weight %0d", names[k], weight[k]), counts[k],
                 real'(classes) * real'(weight[k]) / real'(weight_sum));
      for (int k = 1; k <= 3; k++)
      check_share($sformatf("wrr_classes: %s class, weight %0d", names[k], weight[k]), counts[k],
                  real'(classes) * real'(weight[k]) / real'(weight_sum), 0.05);
    end
    tb_check(passed == 0, $sformatf(
             "%0d fetches of other classes were issued while an urgent SQ waited", passed));
    env.drain(100000, "wrr_classes");
  endtask

  // Round robin over four SQs of one function, whatever their priority class
  task t_rr_sqs();
    int skip = 600;
    int window = 2400;
    int counts[int];
    int drained;
    arbiter_bound(4, 0);
    for (int q = 1; q <= 4; q++) host.create_sq(0, q, 256, q, q - 1);
    env.be.cmd_func_log.delete();
    env.be.cmd_sq_log.delete();
    start_batches(0, 1, 4, 32);
    wait_dispatched(skip / 2, 400000);
    drained = drained_count(0, 1, 4);
    watching = 1;
    fork
      watch_backlog(0, 1, 4);
    join_none
    wait_dispatched(skip + window, 400000);
    watching = 0;
    check_backlogged("rr_sqs", 0, 1, 4, drained);
    feeding = 0;
    for (int q = 1; q <= 4; q++) counts[q] = 0;
    for (int i = skip; i < skip + window; i++) counts[env.be.cmd_sq_log[i]]++;
    for (int q = 1; q <= 4; q++)
      show_share($sformatf("rr_sqs: SQ %0d", q), counts[q], real'(window) / 4.0);
    for (int q = 1; q <= 4; q++)
      check_share($sformatf("rr_sqs: SQ %0d", q), counts[q], real'(window) / 4.0, 0.05);
    env.drain(100000, "rr_sqs");
  endtask

  // Commands of f dispatched in the log between two positions
  function int dispatched(int f, int from, int upto);
    int n = 0;
    for (int i = from; i < upto; i++) if (env.be.cmd_func_log[i] == f) n++;
    return n;
  endfunction

  // IOPS bucket on f1 and bandwidth bucket on f2, each within 5% of its configured rate, while
  // f0 keeps the rate it had alone
  task t_rate_limit();
    int phase = 40000;
    int i0;
    int i1;
    longint t0;
    longint t1;
    real alone;
    real beside;
    real iops;
    real bw;
    // 64/256 command and 4,096/256 = 16 lines per refill, one refill every NUM_FUNC cycles
    real iops_target = 0.25 / real'(TB_NUM_FUNC);
    real bw_target = 16.0 * 64.0 / real'(TB_NUM_FUNC);
    for (int f = 0; f < 3; f++) setup_fn(f, 1);
    env.be.apb_write(16'h1000 + 16'h40 * 1 + 16'h10, {16'd8, 16'd64});
    env.be.apb_write(16'h1000 + 16'h40 * 2 + 16'h14, {16'd128, 16'd4096});
    env.be.cmd_func_log.delete();
    env.be.cmd_cycle_log.delete();
    knobs.lba_size = 512;
    fork_stream(0, 1, 1000000, 32, 3, 1, 1);

    // f0 alone
    cycles(5000);
    i0 = env.be.cmd_func_log.size();
    t0 = longint'(cyc);
    cycles(phase / 2);
    i1 = env.be.cmd_func_log.size();
    t1 = longint'(cyc);
    alone = real'(dispatched(0, i0, i1)) / real'(t1 - t0);

    // f0 beside the two limited functions
    fork_stream(1, 1, 1000000, 32, 3, 1, 1);
    fork_stream(2, 1, 1000000, 8, 0, 8, 8);
    cycles(5000);
    i0 = env.be.cmd_func_log.size();
    t0 = longint'(cyc);
    cycles(phase);
    i1 = env.be.cmd_func_log.size();
    t1 = longint'(cyc);
    beside = real'(dispatched(0, i0, i1)) / real'(t1 - t0);
    iops = real'(dispatched(1, i0, i1)) / real'(t1 - t0);
    bw = real'(dispatched(2, i0, i1)) * 4096.0 / real'(t1 - t0);
    tb_info($sformatf("rate_limit: f1 %0.5f commands per cycle, configured %0.5f", iops, iops_target
            ));
    tb_info($sformatf("rate_limit: f2 %0.3f bytes per cycle, configured %0.3f", bw, bw_target));
    tb_info($sformatf(
            "rate_limit: f0 %0.5f commands per cycle alone, %0.5f beside them", alone, beside));
    for (int f = 0; f < 3; f++) halted[f] = 1;
    wait_streams(3, 2000000);
    halted.delete();
    tb_check(iops >= 0.95 * iops_target && iops <= 1.05 * iops_target, $sformatf(
             "f1 IOPS %0.5f per cycle against %0.5f", iops, iops_target));
    tb_check(bw >= 0.95 * bw_target && bw <= 1.05 * bw_target, $sformatf(
             "f2 bandwidth %0.3f bytes per cycle against %0.3f", bw, bw_target));
    tb_check(
        beside >= 0.95 * alone, $sformatf(
        "f0 fell from %0.5f to %0.5f commands per cycle beside the limited functions", alone, beside
        ));
    env.drain(100000, "rate_limit");
  endtask

  // Pages of f whose host contents are written only by the block or before submission
  function bit movable(int f, longint unsigned iova_page);
    if (env.mmu.moved.exists(dma_guard::key(f, iova_page))) return 0;
    foreach (host.fns[f].sqs[q]) begin
      host_sq sq = host.fns[f].sqs[q];
      if ((iova_page << 12) < sq.base + longint'(sq.entries) * 64 &&
          ((iova_page + 1) << 12) > sq.base)
        return 0;
    end
    return 1;
  endfunction

  // Hold TX from the first payload beat of a translated MWr of f, so the rest of that write
  // stays in the block, and give its page; waits up to limit cycles for such a write
  task hold_mid_write(int f, int limit, int hold, output longint signed page,
                      output longint hold_end);
    page = -1;
    repeat (limit) begin
      @(posedge vif.clk);
      if (vif.pcie_tx_valid && vif.pcie_tx_ready && vif.pcie_tx_sop && !vif.pcie_tx_eop &&
          vif.pcie_tx_data[30] && vif.pcie_tx_data[11:10] == 2'b10 &&
          env.pcie.func_of_rid.exists(
              int'(vif.pcie_tx_data[63:48])
          ) && env.pcie.func_of_rid[int'(vif.pcie_tx_data[63:48])] == f) begin
        longint unsigned addr = vif.pcie_tx_data[29] ?
            {vif.pcie_tx_data[95:64], vif.pcie_tx_data[127:98], 2'b00} :
            {32'h0, vif.pcie_tx_data[95:66], 2'b00};
        hold_end = longint'(cyc) + hold;
        env.pcie.tx_hold_until = longint'(hold_end);
        page = longint'(env.mmu.to_iova(f, addr) >> 12);
        return;
      end
    end
  endtask

  // Page of the last translated request of f on TX, of the given direction
  function longint signed last_page(int f, bit write);
    for (int i = env.pcie.req_log.size() - 1; i >= 0; i--)
    if (env.pcie.req_log[i].func == f && env.pcie.req_log[i].at && env.pcie.req_log[i].write == write)
      return longint'(env.mmu.to_iova(f, env.pcie.req_log[i].addr) >> 12);
    return -1;
  endfunction

  // First page of the aligned 16-page block of the last translated request of f on TX, of the
  // given direction, whose block holds no SQ page. The block of the very last request often
  // holds the function's queues, because CQE writes and SQ fetches are translated too.
  function longint signed last_movable_block(int f, bit write, output int skipped);
    skipped = 0;
    for (int i = env.pcie.req_log.size() - 1; i >= 0; i--)
    if (env.pcie.req_log[i].func == f && env.pcie.req_log[i].at &&
        env.pcie.req_log[i].write == write) begin
      longint unsigned base = (env.mmu.to_iova(f, env.pcie.req_log[i].addr) >> 12) & ~64'hf;
      bit ok = 1;
      for (int k = 0; k < 16; k++) if (!movable(f, base + k)) ok = 0;
      if (ok) return longint'(base);
      skipped++;
    end
    return -1;
  endfunction

  task wait_inval(int id, int limit);
    longint unsigned start = cyc;
    while (env.ats.inval_pending.exists(
        id
    )) begin
      cycles(1);
      if (cyc - start > limit)
        tb_fail($sformatf("invalidation %0d not completed in %0d cycles", id, limit));
    end
  endtask

  task translated_traffic(int f);
    env.mmu.offset[f] = 64'h0000_0300_0000_0000 + (longint'(f) << 36);
    @(negedge vif.clk);
    vif.fn_ats_en[f] = 1'b1;
    setup_fn(f, 2);
  endtask

  // The host moves a page while DMA to it is in flight and invalidates it. Writes through the old
  // translation that reach TX before the invalidation completes are carried to the new page, and
  // any later one fails the test. With stall set the core stops TX in the middle of a write and
  // holds it across the invalidation of that write's page.
  task t_ats_inval_dma(bit stall);
    int moved = 0;
    int held = 0;
    translated_traffic(0);
    setup_fn(1, 1);
    env.pcie.log_requests = 1;
    fork_stream(0, 1, 30, 8, 0, 64, 128);
    fork_stream(0, 2, 30, 8, 2, 8, 128);
    fork_stream(1, 1, 30, 8, 2, 1, 64);
    cycles(3000);
    for (int i = 0; i < 12; i++) begin
      longint signed page;
      longint hold_end = 0;
      int id;
      cycles(int'(rng.range(300, 1200)));
      env.pcie.req_log.delete();
      if (stall) begin
        hold_mid_write(0, 3000, 2000, page, hold_end);
      end else begin
        cycles(50);
        page = last_page(0, i % 2 == 0);
      end
      if (page < 0 || !movable(0, page)) continue;
      env.mmu.move_page(0, page, env.mem);
      env.ats.invalidate(0, page, 0, id);
      moved++;
      if (stall) begin
        held++;
        while (env.ats.inval_pending.exists(id) && longint'(cyc) < hold_end) cycles(1);
        tb_check(longint'(cyc) >= hold_end, $sformatf(
                 "invalidation of page 0x%0h completed while TX held its write", page));
      end
      wait_inval(id, 40000);
    end
    tb_info($sformatf(
            "%0d pages moved, %0d TLPs used an old translation before its completion",
            moved,
            env.pcie.old_translation_tlps
            ));
    tb_check(moved >= 4, $sformatf("only %0d pages with DMA in flight were found", moved));
    if (stall) tb_check(held >= 4, $sformatf("only %0d held writes were found", held));
    else tb_check(env.pcie.old_translation_tlps > 0, "no DMA used a page while it was moved");
    env.pcie.log_requests = 0;
    wait_streams(3, 3000000);
    env.drain(100000, stall ? "ats_inval_stall" : "ats_inval_dma");
  endtask

  // Range invalidations of 16 moved pages around a page in use, and one of the whole function
  task t_ats_inval_range();
    int moved = 0;
    translated_traffic(0);
    env.pcie.log_requests = 1;
    fork_stream(0, 1, 24, 8, 0, 64, 128);
    fork_stream(0, 2, 24, 8, 1, 64, 128);
    cycles(3000);
    for (int i = 0; i < 12; i++) begin
      longint signed page;
      longint unsigned base;
      int skipped;
      int id;
      cycles(int'(rng.range(500, 1500)));
      if (i == 11) begin
        env.ats.invalidate(0, 0, 52, id);
        wait_inval(id, 40000);
        continue;
      end

      // Host-to-controller data moves in bursts one host round trip apart, so wait for a
      // request instead of sampling a fixed window
      env.pcie.req_log.delete();
      page = -1;
      for (int w = 0; w < 4000 && page < 0; w += 16) begin
        cycles(16);
        page = last_movable_block(0, i % 2 == 0, skipped);
      end
      tb_info($sformatf("ats_inval_range: round %0d, %0d %s in blocks it cannot move%s", i,
                        skipped, (i % 2 == 0) ? "writes" : "reads",
                        (page < 0) ? ", no block to move in 4000 cycles" : ""));
      if (page < 0) continue;
      base = longint'(page);
      for (int k = 0; k < 16; k++) env.mmu.move_page(0, base + k, env.mem);
      env.ats.invalidate(0, base, 4, id);
      moved++;
      wait_inval(id, 40000);
    end
    tb_info($sformatf(
            "%0d ranges moved, %0d TLPs used an old translation before completion",
            moved,
            env.pcie.old_translation_tlps
            ));
    tb_check(moved >= 3, $sformatf("only %0d ranges could be moved", moved));
    env.pcie.log_requests = 0;
    wait_streams(2, 3000000);
    env.drain(100000, "ats_inval_range");
  endtask

  // f1 floods its own cache sets with fresh pages while f2 keeps a small working set
  // With qd 1 only one fetch of f1's SQ is in flight at a time, so a translation miss on its SQ
  // page cannot reorder two of its fetches
  task t_ats_own_sets(int qd, int blocks);
    longint unsigned warm;
    longint unsigned flood;
    env.mmu.offset[1] = 64'h0000_0300_0000_0000;
    env.mmu.offset[2] = 64'h0000_0500_0000_0000;
    @(negedge vif.clk);
    vif.fn_ats_en[1] = 1'b1;
    vif.fn_ats_en[2] = 1'b1;
    setup_fn(1, 1);
    setup_fn(2, 1);
    fork_stream(2, 1, 200, 4, 3, 1, 1);
    wait_streams(1, 400000);
    warm  = env.ats.requests_by_func[2];
    flood = env.ats.requests_by_func.exists(1) ? env.ats.requests_by_func[1] : 0;
    fork_stream(1, 1, 400 * 8 / blocks, qd, 0, blocks, blocks);
    fork_stream(2, 1, 300, 4, 3, 1, 1);
    wait_streams(2, 3000000);
    flood = env.ats.requests_by_func[1] - flood;
    tb_info($sformatf(
            "ats_own_sets: f1 made %0d translation requests, f2 %0d after warm-up",
            flood,
            env.ats.requests_by_func[2] - warm
            ));
    tb_check(flood >= 300, $sformatf("f1 made only %0d translation requests", flood));
    tb_check(env.ats.requests_by_func[2] == warm, $sformatf(
             "f2 needed %0d more translations while f1 flooded its own sets",
             env.ats.requests_by_func[2] - warm
             ));
    env.drain(100000, "ats_own_sets");
  endtask

  // Host-to-controller bytes per cycle of one phase of 128 KiB writes
  task write_phase(int mrrs, output real rate);
    host_cmd cmds[$];
    longint first = -1;
    longint last = 0;
    @(negedge vif.clk);
    vif.fn_mrrs[0] = 3'(mrrs);
    cycles(4);
    for (int i = 0; i < 8; i++) begin
      host_cmd c = host.io_cmd(0, 1, 0, rng.range(0, 1 << 20), 256, 0);
      cmds.push_back(c);
    end
    foreach (cmds[i]) begin
      if (i >= 4) host.wait_done(cmds[i-4], 400000);
      host.submit(cmds[i]);
    end
    foreach (cmds[i]) host.wait_done(cmds[i], 400000);
    foreach (cmds[i]) begin
      if (first < 0 || cmds[i].dispatch_cycle < first) first = cmds[i].dispatch_cycle;
      if (cmds[i].done_cycle > last) last = cmds[i].done_cycle;
    end
    rate = 8.0 * 131072.0 / real'(last - first);
  endtask

  // Review row R16: 128 KiB writes at a 128-byte read request size against 512 bytes
  task t_write_128k_mrrs128();
    real at512;
    real at128;
    setup_fn(0, 1);
    knobs.lba_size = 512;
    write_phase(2, at512);
    write_phase(0, at128);
    tb_info($sformatf(
            "write_128k_mrrs128: %0.2f bytes per cycle (%0.2f GB/s) at MRRS 128, %0.2f (%0.2f GB/s) at MRRS 512",
            at128,
            at128 * 0.4,
            at512,
            at512 * 0.4
            ));
    tb_check(at128 >= 0.9 * at512, $sformatf(
             "write bandwidth at MRRS 128 is %0.2f bytes per cycle, %0.2f at MRRS 512", at128, at512
             ));
    env.drain(100000, "write_128k_mrrs128");
  endtask

  // Chained PRP lists with an offset in PRP1 at one memory page size, reads and writes mixed
  task prp_run(int f, int count);
    int page = 4096 << host.fns[f].mps;
    host_cmd inflight[$];
    for (int i = 0; i < count; i++) begin
      int pages = 6 + int'(rng.range(0, 2));
      int off1 = int'(rng.range(0, page / 4 - 1)) * 4;
      int blocks = (pages * page - off1) / 512 - int'(rng.range(0, 3));
      int list_off = page - 8 * int'(rng.range(2, 4));
      host_cmd c;
      if (i % 3 == 2) list_off = int'(rng.range(0, page / 8 - 1)) * 8;
      c = host.io_cmd(f, 1, i % 2 == 0, rng.range(0, 1 << 20), blocks, off1, list_off);
      if (inflight.size() >= 2) host.wait_done(inflight.pop_front(), 400000);
      host.submit(c);
      inflight.push_back(c);
    end
    foreach (inflight[i]) host.wait_done(inflight[i], 400000);
    streams_done++;
  endtask

  // Memory page sizes of 4, 8 and 16 KiB at once on three functions
  task t_prp_mps();
    knobs.lba_size = 512;
    for (int f = 0; f < 3; f++) begin
      host.enable(f, 32, 32, f);
      host.create_cq(f, 1, 64, 1, 0);
      host.create_sq(f, 1, 64, 1);
    end
    for (int f = 0; f < 3; f++) begin
      automatic int fn = f;
      fork
        prp_run(fn, 9);
      join_none
    end
    wait_streams(3, 3000000);
    env.drain(100000, "prp_mps");
  endtask
endclass
