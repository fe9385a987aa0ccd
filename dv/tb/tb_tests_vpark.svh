// A full park store, express XFERs beside backlogged functions, and a deletion beside long transfers

class tb_tests_vpark extends tb_tests_vxlat;
  // park_store_full: functions 0 to 13 miss on every page, function 14 is measured
  localparam int PARK_MISSING = 14;
  localparam int PARK_PROBE = 14;
  localparam int PARK_DEPTH = 16;
  localparam int PARK_PROBES = 200;
  // Transfers that fill the park store and the unreserved contexts at XCTX_LIMIT 4
  localparam int PARK_STORE = 48;
  localparam int PARK_CONTEXTS = 14;

  // express_share: function 0 has one XFER at a time, functions 1 to 3 are backlogged, all of
  // weight 1, and every command is a 1 KiB read
  localparam int SHARE_SERIAL = 0;
  localparam int SHARE_LAST = 3;
  localparam int SHARE_BLOCKS = 2;
  localparam int SHARE_WINDOW = 16384;
  localparam real SHARE_TOLERANCE = 0.05;

  // delete_beside_long: function 0 deletes SQ 1 while functions 1 to 4 run 128 KiB reads
  localparam int DELETER = 0;
  localparam int LONG_FIRST = 1;
  localparam int LONG_LAST = 4;
  localparam int LONG_DEPTH = 8;
  localparam int LONG_BLOCKS = 256;
  localparam int DELETED_CMDS = 8;
  // Admin grant bound of the specification: 16 cycles to the arbiter, then 64 grants of 4
  localparam int DELETE_FETCH_BOUND = 16 + 4 * 64;
  localparam int DELETE_LIMIT = 400000;

  longint unsigned park_base;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "park_store_full": t_park_store_full();
      "express_share": t_express_share();
      "delete_beside_long": t_delete_beside_long();
      default: found = 0;
    endcase
  endtask

  // park_store_full

  function host_cmd park_probe_cmd(bit to_host);
    host.fns[PARK_PROBE].next_page = park_base;
    return host.io_cmd(PARK_PROBE, 1, to_host, rng.range(0, 1 << 20),
                       4096 / int'(knobs.lba_size));
  endfunction

  // Keep PARK_DEPTH commands of a missing function in flight, reads and writes in turn
  task feed_park(int f);
    host_sq sq = host.fns[f].sqs[1];
    host_cq cq = host.fns[f].cqs[sq.cqid];
    longint unsigned base = cq.cqes;
    int count = 0;
    while (feeding && !halted.exists(f)) begin
      int inflight = count - int'(cq.cqes - base);
      if (inflight < PARK_DEPTH) begin
        for (int i = inflight; i < PARK_DEPTH; i++) begin
          host.submit(miss_cmd(f, count % 2 == 0, 0), 0);
          count++;
        end
        host.ring_sq(f, 1);
      end
      cycles(4);
    end
  endtask

  function int park_held_functions();
    bit seen[int];
    foreach (env.ats.held_q[i]) begin
      int f = int'(env.ats.held_q[i].msg.func);
      if (f < PARK_MISSING) seen[f] = 1;
    end
    foreach (seen[f]) held_at[f]++;
    return seen.size();
  endfunction

  function int park_open_transfers();
    int open = 0;
    for (int f = 0; f < PARK_MISSING; f++) open += open_transfers(f);
    return open;
  endfunction

  // Function 14 alternates 4 KiB reads and writes at queue depth 1 on its cached pages
  task park_probe_phase(string what, output longint reads[$], output longint writes[$],
                        output int loaded, output int crowded, output longint open_sum);
    loaded = 0;
    crowded = 0;
    open_sum = 0;
    held_at.delete();
    for (int f = 0; f < PARK_MISSING; f++) held_at[f] = 0;
    for (int i = 0; i < PARK_PROBES; i++) begin
      bit to_host = (i % 2 == 0);
      host_cmd c = park_probe_cmd(to_host);
      int open;
      cycles(int'(rng.range(50, 150)));
      if (park_held_functions() > 0) loaded++;
      open = park_open_transfers();
      open_sum += open;
      if (open > PARK_STORE + PARK_CONTEXTS) crowded++;
      host.submit(c);
      host.wait_done(c, 100000);
      tb_check(c.status == ST_SUCCESS, $sformatf(
               "park_store_full %s: f%0d cid %0d %s ended with status 0x%0h", what, PARK_PROBE,
               c.cid, to_host ? "read" : "write", c.status));
      tb_check(c.dispatch_cycle >= 0 && c.cqe_sop_cycle >= 0, $sformatf(
               "park_store_full %s: latency probe points missing for f%0d cid %0d", what,
               PARK_PROBE, c.cid));
      if (to_host) reads.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
      else writes.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
    end
  endtask

  // Function 14 at queue depth 1 on translated pages, alone and then beside functions 0 to 13,
  // which keep 16 reads and writes each in flight on fresh pages whose translations the agent
  // answers after FLOOD_HOLD cycles. Their transfers are more than the park store holds.
  task t_park_store_full();
    longint alone_reads[$];
    longint alone_writes[$];
    longint beside_reads[$];
    longint beside_writes[$];
    int alone_loaded;
    int alone_crowded;
    longint alone_open;
    int beside_loaded;
    int beside_crowded;
    longint beside_open;
    longint unsigned warm_requests;
    longint unsigned miss_cqes[int];
    longint unsigned start;
    real alone_p99;
    real beside_p99;
    real read_growth;
    real write_growth;

    knobs.link_limit = 0;
    knobs.host_rt_jitter = 0;
    for (int f = 0; f <= PARK_PROBE; f++)
      env.mmu.offset[f] = 64'h0000_0300_0000_0000 + (longint'(f) << 36);
    @(negedge vif.clk);
    for (int f = 0; f <= PARK_PROBE; f++) vif.fn_ats_en[f] = 1'b1;
    setup_range(0, PARK_MISSING - 1, 1, 128, 128);
    setup_fn(PARK_PROBE, 1);
    park_base = host.fns[PARK_PROBE].next_page + 64'h10_0000;

    // Translations of function 14 ahead of the runs
    for (int i = 0; i < 64; i++) begin
      host_cmd c = park_probe_cmd(i % 2 == 0);
      host.submit(c);
      host.wait_done(c, 100000);
    end
    warm_requests = env.ats.requests_by_func[PARK_PROBE];

    // Function 14 alone
    park_probe_phase("alone", alone_reads, alone_writes, alone_loaded, alone_crowded, alone_open);
    tb_info($sformatf(
            "park_store_full alone: f%0d COMMAND to CQE p50 %0.0f p99 %0.0f for reads, p50 %0.0f p99 %0.0f for writes",
            PARK_PROBE, percentile(alone_reads, 0.5), percentile(alone_reads, 0.99),
            percentile(alone_writes, 0.5), percentile(alone_writes, 0.99)));

    // The missing functions start with their translations held, and each has one waiting
    for (int f = 0; f < PARK_MISSING; f++) begin
      env.ats.hold_of[f] = FLOOD_HOLD;
      miss_cqes[f] = host.io_cqes(f);
    end
    feeding = 1;
    for (int f = 0; f < PARK_MISSING; f++) begin
      automatic int fn = f;
      fork
        feed_park(fn);
      join_none
    end
    start = cyc;
    held_at.delete();
    while (park_held_functions() < PARK_MISSING) begin
      cycles(16);
      if (cyc - start > 8 * FLOOD_HOLD)
        tb_fail($sformatf(
                "park_store_full: fewer than %0d missing functions have translations held after %0d cycles",
                PARK_MISSING, 8 * FLOOD_HOLD));
    end
    cycles(FLOOD_HOLD);

    // Function 14 beside them
    start = cyc;
    park_probe_phase("beside", beside_reads, beside_writes, beside_loaded, beside_crowded,
                     beside_open);
    tb_info($sformatf(
            "park_store_full beside: f%0d COMMAND to CQE p50 %0.0f p99 %0.0f for reads, p50 %0.0f p99 %0.0f for writes",
            PARK_PROBE, percentile(beside_reads, 0.5), percentile(beside_reads, 0.99),
            percentile(beside_writes, 0.5), percentile(beside_writes, 0.99)));
    tb_info($sformatf(
            "park_store_full beside: at %0d of %0d f%0d doorbells a missing function had a translation held, at %0d more than %0d of their XFERs were open, %0.1f open on average",
            beside_loaded, PARK_PROBES, PARK_PROBE, beside_crowded, PARK_STORE + PARK_CONTEXTS,
            real'(beside_open) / real'(PARK_PROBES)));
    for (int f = 0; f < PARK_MISSING; f++)
      tb_info($sformatf(
              "park_store_full: f%0d completed %0d commands in %0d cycles and had translations held at %0d f%0d doorbells",
              f, host.io_cqes(f) - miss_cqes[f], cyc - start, held_at[f], PARK_PROBE));

    // Every missing function finishes its commands
    feeding = 0;
    env.drain(400000, "park_store_full");
    for (int f = 0; f < PARK_MISSING; f++) env.ats.hold_of.delete(f);

    // Growth of the p99 against the run alone, reads and writes apart
    alone_p99 = percentile(alone_reads, 0.99);
    beside_p99 = percentile(beside_reads, 0.99);
    read_growth = beside_p99 - alone_p99;
    tb_info($sformatf("park_store_full: f%0d read p99 %0.0f beside, %0.0f alone, growth %0.0f, allowance %0d",
                      PARK_PROBE, beside_p99, alone_p99, read_growth, COMPLETION_MARGIN));
    alone_p99 = percentile(alone_writes, 0.99);
    beside_p99 = percentile(beside_writes, 0.99);
    write_growth = beside_p99 - alone_p99;
    tb_info($sformatf("park_store_full: f%0d write p99 %0.0f beside, %0.0f alone, growth %0.0f, allowance %0d",
                      PARK_PROBE, beside_p99, alone_p99, write_growth, COMPLETION_MARGIN));
    tb_check(read_growth <= COMPLETION_MARGIN, $sformatf(
             "park_store_full: f%0d 4 KiB read at queue depth 1, COMMAND to CQE p99 %0.0f beside %0d functions whose translations wait %0d cycles, %0.0f alone, allowance %0d",
             PARK_PROBE, percentile(beside_reads, 0.99), PARK_MISSING, FLOOD_HOLD,
             percentile(alone_reads, 0.99), COMPLETION_MARGIN));
    tb_check(write_growth <= COMPLETION_MARGIN, $sformatf(
             "park_store_full: f%0d 4 KiB write at queue depth 1, COMMAND to CQE p99 %0.0f beside %0d functions whose translations wait %0d cycles, %0.0f alone, allowance %0d",
             PARK_PROBE, percentile(beside_writes, 0.99), PARK_MISSING, FLOOD_HOLD,
             percentile(alone_writes, 0.99), COMPLETION_MARGIN));

    // The load was there, every missing function moved, and function 14 never missed. The
    // missing functions' requests come in rounds of the agent's hold, so each needs its
    // translations held at only half of the doorbells.
    for (int f = 0; f < PARK_MISSING; f++) begin
      tb_check(held_at[f] >= PARK_PROBES / 2, $sformatf(
               "park_store_full: f%0d had translations held at only %0d of %0d f%0d doorbells", f,
               held_at[f], PARK_PROBES, PARK_PROBE));
      tb_check(host.io_cqes(f) > miss_cqes[f], $sformatf(
               "park_store_full: f%0d completed no command beside f%0d", f, PARK_PROBE));
    end
    tb_check(env.ats.requests_by_func[PARK_PROBE] == warm_requests, $sformatf(
             "park_store_full: f%0d made %0d translation requests after warm-up", PARK_PROBE,
             env.ats.requests_by_func[PARK_PROBE] - warm_requests));
  endtask

  // express_share

  // Function 0's back end sends its next XFER only after the XFER_DONE of the one before, so
  // every XFER of it finds nothing else of its function in the DMA engine and is express.
  // Functions 1 to 3 keep their SQs full. The requirement's fair share is a share of the
  // commands at the back-end command port over 16,384-command windows, and the specification
  // gives no byte share, so commands are checked and bytes are printed. Function 0 may fall
  // short of its share, since its own back end limits it, and the others then split the rest.
  task t_express_share();
    int nf = SHARE_LAST + 1;
    int admit;
    bit admit_present;
    int warm;
    int first;
    int stop;
    int counts[int];
    longint unsigned bytes_first[int];
    longint unsigned bytes_last[int];
    longint unsigned bytes_total = 0;
    int empty_before[int];
    longint t_first;
    longint t_last;
    real share;
    real rest_share;
    real over;
    real worst = 0.0;
    int worst_fn = -1;

    read_admit_window(admit, admit_present);
    knobs.be_latency = 0;
    knobs.lba_size = 512;
    for (int f = 0; f < nf; f++) set_weight(f, 1);
    setup_range(0, nf - 1, 1, 1024, 1024);
    env.be.serial_xfer[SHARE_SERIAL] = 1;
    tb_info($sformatf("express_share: %0d functions of weight 1, ADMIT_WINDOW %0d%s", nf, admit,
                      admit_present ? "" : " (no register)"));

    feeding = 1;
    for (int f = 0; f < nf; f++) begin
      automatic int fn = f;
      sent[fn] = 0;
      fork
        feed_full(fn, 1, 1, SHARE_BLOCKS, 64);
      join_none
    end

    // The window fills before the measurement starts
    warm = ((admit < TB_NUM_TAG) ? admit : TB_NUM_TAG) + 1024;
    while (env.be.cmd_func_log.size() < warm) cycles(64);
    first = env.be.cmd_func_log.size();
    stop = first + SHARE_WINDOW;
    for (int f = 0; f < nf; f++) begin
      bytes_first[f] = env.be.xfer_bytes_by_func.exists(f) ? env.be.xfer_bytes_by_func[f] : 0;
      empty_before[f] = host.fns[f].sqs[1].empty_count;
    end
    while (env.be.cmd_func_log.size() < stop) cycles(64);
    for (int f = 0; f < nf; f++) begin
      bytes_last[f] = env.be.xfer_bytes_by_func.exists(f) ? env.be.xfer_bytes_by_func[f] : 0;
      bytes_total += bytes_last[f] - bytes_first[f];
    end
    t_first = env.be.cmd_cycle_log[first];
    t_last = env.be.cmd_cycle_log[stop-1];
    tb_info($sformatf("express_share: commands %0d to %0d in cycles %0d to %0d", first, stop - 1,
                      t_first, t_last));

    for (int f = 0; f < nf; f++) begin
      host_sq sq = host.fns[f].sqs[1];
      counts[f] = 0;
      tb_check(sq.empty_count == empty_before[f], $sformatf(
               "express_share: f%0d SQ ran empty at cycle %0d inside the measurement",
               f, sq.empty_cycle));
    end
    for (int i = first; i < stop; i++) counts[env.be.cmd_func_log[i]]++;

    // Function 0 no more than its share, the others within the tolerance of what it left
    share = real'(SHARE_WINDOW) / real'(nf);
    rest_share = real'(SHARE_WINDOW - counts[SHARE_SERIAL]) / real'(nf - 1);
    for (int f = 0; f < nf; f++) begin
      real dev;
      real want = (f == SHARE_SERIAL) ? share : rest_share;
      dev = (real'(counts[f]) - want) / want;
      tb_info($sformatf(
              "express_share: f%0d%s dispatched %0d commands, share %0.1f (%0.2f%%), moved %0d bytes, %0.2f%% of the %0d bytes moved",
              f, (f == SHARE_SERIAL) ? string'(" (one XFER at a time)") : string'(""), counts[f],
              want,
              100.0 * dev, bytes_last[f] - bytes_first[f],
              100.0 * real'(bytes_last[f] - bytes_first[f]) / real'(bytes_total), bytes_total));
      if (f != SHARE_SERIAL && dev < 0) dev = -dev;
      if (dev > worst) begin
        worst = dev;
        worst_fn = f;
      end
    end
    over = (real'(counts[SHARE_SERIAL]) - share) / share;
    tb_check(over <= SHARE_TOLERANCE, $sformatf(
             "express_share: f%0d, whose XFERs are each express, dispatched %0d of %0d commands against a share of %0.1f (%0.2f%% over, target 5%%) beside %0d backlogged functions of equal weight",
             SHARE_SERIAL, counts[SHARE_SERIAL], SHARE_WINDOW, share, 100.0 * over, nf - 1));
    tb_check(worst <= SHARE_TOLERANCE, $sformatf(
             "express_share: f%0d dispatched %0d of %0d commands, %0.2f%% off its share, target 5%%",
             worst_fn, counts[worst_fn], SHARE_WINDOW, 100.0 * worst));

    feeding = 0;
    env.be.serial_xfer.delete();
    flr_all(0, nf - 1, 200000);
    tb_info("express_share: every function reset");
  endtask

  // delete_beside_long

  // Commands of the deleter's SQ 1 whose XFER the back end has sent and the block not answered
  function int deleter_open_xfers();
    int open = 0;
    foreach (env.be.tags[t])
    if (env.be.tags[t].busy && env.be.tags[t].func == DELETER && env.be.tags[t].sqid == 1 &&
        env.be.tags[t].xfer_out)
      open++;
    return open;
  endfunction

  // Delete I/O SQ 1 of the deleter through its admin SQ, then check what the host sees as
  // host.delete_sq does. took is doorbell to CQE, fetch is doorbell to the SQE read.
  task delete_timed(string what, host_cmd held[$], output longint took, output longint fetch,
                    output longint abort_to_done);
    host_cmd c = host.new_cmd(DELETER, 0, OPC_DELETE_SQ);
    longint unsigned start;
    longint abort_cycle = -1;
    longint last_done = -1;
    int aborted = 0;
    c.sqe = host.make_sqe(OPC_DELETE_SQ, c.cid, 0, 0, 0, 32'd1, 0, 0);
    c.check_dw0 = 0;
    host.submit(c);
    start = cyc;
    while (!c.done) begin
      cycles(16);
      if (cyc - start > DELETE_LIMIT)
        tb_fail($sformatf("delete_beside_long %s: f%0d Delete I/O SQ 1 open after %0d cycles",
                          what, DELETER, DELETE_LIMIT));
    end
    tb_check(c.status == ST_SUCCESS, $sformatf(
             "delete_beside_long %s: f%0d Delete I/O SQ 1 status 0x%0h", what, DELETER, c.status));
    tb_check(c.db_cycle >= 0 && c.fetch_mrd_cycle >= 0 && c.done_cycle >= 0, $sformatf(
             "delete_beside_long %s: f%0d Delete I/O SQ 1 has no doorbell, SQE read or CQE", what,
             DELETER));
    took = c.done_cycle - c.db_cycle;
    fetch = c.fetch_mrd_cycle - c.db_cycle;

    // Every fetched command of the SQ has completed, and the rest are dropped
    begin
      longint unsigned keys[$];
      foreach (host.outstanding[k])
      if (host.outstanding[k].func == DELETER && host.outstanding[k].sqid == 1) begin
        tb_check(host.outstanding[k].fetch_mrd_cycle < 0 && !host.outstanding[k].dispatched,
                 $sformatf("delete_beside_long %s: f%0d Delete SQ 1 completed before fetched cid %0d",
                           what, DELETER, host.outstanding[k].cid));
        keys.push_back(k);
      end
      foreach (keys[i]) begin
        host.outstanding[keys[i]].discarded = 1;
        host.guard.release_owner(host.outstanding[keys[i]].owner);
        host.outstanding.delete(keys[i]);
      end
      host.drop_sq(DELETER, 1);
    end
    foreach (held[i]) begin
      tb_check(held[i].discarded || (held[i].done && (held[i].status == ST_SUCCESS ||
                                                      held[i].status == ST_ABORT_SQ_DELETION)),
               $sformatf("delete_beside_long %s: cid %0d of the deleted SQ: done %0b status 0x%0h",
                         what, held[i].cid, held[i].done, held[i].status));
      if (held[i].done && held[i].status == ST_ABORT_SQ_DELETION) aborted++;
      if (held[i].xfer_done_cycle > last_done) last_done = held[i].xfer_done_cycle;
    end
    foreach (env.be.aborts[i])
    if (env.be.aborts[i].func == DELETER && env.be.aborts[i].sq && env.be.aborts[i].sqid == 1 &&
        env.be.aborts[i].cmd_cycle >= longint'(start))
      abort_cycle = env.be.aborts[i].cmd_cycle;
    tb_check(abort_cycle >= 0, $sformatf(
             "delete_beside_long %s: no SQ-scope ABORT reached the back end for the deletion",
             what));
    abort_to_done = (last_done > abort_cycle) ? last_done - abort_cycle : 0;
    tb_info($sformatf(
            "delete_beside_long %s: Delete I/O SQ read %0d and completed %0d cycles after its doorbell, %0d of %0d commands aborted, last XFER_DONE %0d cycles after the ABORT",
            what, fetch, took, aborted, held.size(), abort_to_done));
  endtask

  // Function 0 deletes its SQ 1 with 4 KiB reads on it, first alone with the commands held in
  // the back end, then while functions 1 to 4 keep eight 128 KiB reads each in flight, which
  // hold every unreserved transfer context, and function 0's XFERs wait in the DMA engine.
  // The specification bounds the Delete's SQE read and gives no bound on its completion, so the
  // completion is printed beside the run alone and checked only to happen.
  task t_delete_beside_long();
    host_cmd held[$];
    longint alone_took;
    longint alone_fetch;
    longint alone_abort;
    longint beside_took;
    longint beside_fetch;
    longint beside_abort;
    int queued;
    int long_open;
    longint unsigned start;

    knobs.lba_size = 512;
    setup_fn(DELETER, 1);
    setup_range(LONG_FIRST, LONG_LAST, 1, 64, 64);

    // Alone, with the commands dispatched and held in the back end
    env.be.latency_of[DELETER] = 20000;
    for (int i = 0; i < DELETED_CMDS; i++) begin
      host_cmd c = host.io_cmd(DELETER, 1, 1, rng.range(0, 1 << 20), 8);
      host.submit(c, i == DELETED_CMDS - 1);
      held.push_back(c);
    end
    start = cyc;
    foreach (held[i])
    while (!held[i].dispatched) begin
      cycles(16);
      if (cyc - start > 20000)
        tb_fail($sformatf("delete_beside_long alone: f%0d cid %0d not dispatched", DELETER,
                          held[i].cid));
    end
    delete_timed("alone", held, alone_took, alone_fetch, alone_abort);
    env.be.latency_of.delete(DELETER);
    host.create_sq(DELETER, 1, 64, 1);
    held.delete();

    // The long reads take the contexts
    start_feeders(LONG_FIRST, LONG_LAST, 1, LONG_BLOCKS, LONG_DEPTH);
    start = cyc;
    long_open = 0;
    while (long_open < 2 * PARK_CONTEXTS) begin
      cycles(64);
      long_open = 0;
      for (int f = LONG_FIRST; f <= LONG_LAST; f++) long_open += open_transfers(f);
      if (cyc - start > 100000)
        tb_fail($sformatf("delete_beside_long: only %0d 128 KiB XFERs open after 100000 cycles",
                          long_open));
    end
    cycles(4000);

    // Function 0's reads, whose XFERs queue behind the long transfers
    for (int i = 0; i < DELETED_CMDS; i++) begin
      host_cmd c = host.io_cmd(DELETER, 1, 1, rng.range(0, 1 << 20), 8);
      host.submit(c, i == DELETED_CMDS - 1);
      held.push_back(c);
    end
    start = cyc;
    queued = 0;
    while (queued < DELETED_CMDS / 2) begin
      cycles(16);
      queued = deleter_open_xfers();
      if (cyc - start > 40000)
        tb_fail($sformatf("delete_beside_long: f%0d has only %0d XFERs open after 40000 cycles",
                          DELETER, queued));
    end
    long_open = 0;
    for (int f = LONG_FIRST; f <= LONG_LAST; f++) long_open += open_transfers(f);
    tb_info($sformatf(
            "delete_beside_long beside: deleting with %0d f%0d XFERs and %0d 128 KiB XFERs open",
            queued, DELETER, long_open));
    delete_timed("beside", held, beside_took, beside_fetch, beside_abort);

    tb_info($sformatf(
            "delete_beside_long: Delete I/O SQ completed %0d cycles after its doorbell beside the long transfers, %0d alone",
            beside_took, alone_took));
    tb_check(alone_fetch <= DELETE_FETCH_BOUND && beside_fetch <= DELETE_FETCH_BOUND, $sformatf(
             "delete_beside_long: Delete I/O SQ read %0d cycles after its doorbell alone and %0d beside the long transfers, bound %0d",
             alone_fetch, beside_fetch, DELETE_FETCH_BOUND));

    // The long reads finish with their data checked
    feeding = 0;
    env.drain(400000, "delete_beside_long");
  endtask
endclass
