// Serial back ends beside stalled and backlogged functions and beside a queue-depth-1 function

class tb_tests_vexpr extends tb_tests_vpark;
  // Every command of these tests is a 4 KiB read of 512-byte blocks
  localparam int EXPR_BLOCKS = 8;
  localparam real EXPR_TOLERANCE = 0.05;

  // serial_beside_stalled: function 0 has one XFER at a time, function 1 waits FLOOD_HOLD cycles
  // for every data translation, functions 2 and 3 are backlogged, all of weight 1
  localparam int STALL_SERIAL = 0;
  localparam int STALL_MISSING = 1;
  localparam int STALL_LAST = 3;
  localparam int STALL_WINDOW = 16384;
  localparam int STALL_WARM = 1024;
  localparam int SERIAL_MEASURED = 256;

  // serial_alone: a queue-depth-1 reference, then the same function with one XFER at a time
  localparam int ALONE_FN = 0;
  localparam int ALONE_REFERENCE = 64;
  localparam int ALONE_COMMANDS = 512;

  // qd1_beside_serial: functions 0 to 2 are backlogged, function 3 has one XFER at a time, and
  // function 4 (PROBE_FN) is measured at queue depth 1
  localparam int BESIDE_LAST_BULK = 2;
  localparam int BESIDE_SERIAL = 3;
  localparam int BESIDE_PROBES = 400;
  localparam int BESIDE_LIMIT = 400000;
  localparam int BESIDE_SETTLE = 8192;
  // Doorbell to COMMAND target at p99 beside saturated functions
  localparam int LOADED_DISPATCH_TARGET = 400;

  // MWr of the queue-depth-1 and the serial function on TX, by the cycle of their sop beat
  longint probe_writes_tx[$];
  longint serial_writes_tx[$];

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "serial_beside_stalled": t_serial_beside_stalled();
      "serial_alone": t_serial_alone();
      "qd1_beside_serial": t_qd1_beside_serial();
      default: found = 0;
    endcase
  endtask

  // CQEs of one function until count more have landed, as commands per cycle
  task completion_rate(int f, int count, int limit, string test, output real rate);
    longint unsigned base = host.io_cqes(f);
    longint unsigned start = cyc;
    while (host.io_cqes(f) - base < count) begin
      cycles(16);
      if (cyc - start > limit)
        tb_fail($sformatf("%s: f%0d completed only %0d of %0d commands in %0d cycles", test, f,
                          host.io_cqes(f) - base, count, limit));
    end
    rate = real'(host.io_cqes(f) - base) / real'(cyc - start);
  endtask

  // serial_beside_stalled

  // The serial function's back end holds each XFER until the one before it is done, so it has
  // at most one transfer in the DMA engine. Its own back end limits it to its rate alone, which
  // is measured first. Beside the others it must get, less the 5% tolerance, at least the smaller
  // of that rate and each of two shares: its weighted share of the commands dispatched in the
  // window, and its weighted share of the link payload rate. The second one holds even while the
  // stalled function leaves the link idle, because a share round counts a cycle with nothing to
  // move at about the link payload rate and the stalled function stays in the weight sum.
  task t_serial_beside_stalled();
    int nf = STALL_LAST + 1;
    int window = STALL_WINDOW;
    int first;
    int stop;
    int counts[int];
    int empty_before[int];
    int held_samples = 0;
    int open_samples = 0;
    int samples = 0;
    longint unsigned bytes_first[int];
    longint unsigned bytes_moved[int];
    longint unsigned bytes_total = 0;
    longint unsigned bytes_start;
    longint span;
    real link = real'(knobs.link_rate_x8) / 8.0;
    real alone_rate;
    real share;
    real capacity;
    real want;
    real serial_rate;
    real link_share;
    real alone_bytes;

    void'($value$plusargs("share_window=%d", window));
    knobs.be_latency = 0;
    knobs.lba_size = 512;
    env.mmu.offset[STALL_MISSING] = 64'h0000_0300_0000_0000;
    @(negedge vif.clk);
    vif.fn_ats_en[STALL_MISSING] = 1'b1;
    for (int f = 0; f < nf; f++) set_weight(f, 1);
    setup_range(0, nf - 1, 1, 128, 128);
    env.be.serial_xfer[STALL_SERIAL] = 1;
    env.ats.hold_of[STALL_MISSING] = FLOOD_HOLD;

    // The serial function alone
    feeding = 1;
    sent[STALL_SERIAL] = 0;
    fork
      feed_full(STALL_SERIAL, 1, 1, EXPR_BLOCKS, 64);
    join_none
    completion_rate(STALL_SERIAL, 64, 100000, "serial_beside_stalled", alone_rate);
    completion_rate(STALL_SERIAL, SERIAL_MEASURED, 400000, "serial_beside_stalled", alone_rate);
    tb_info($sformatf("serial_beside_stalled: f%0d alone completed one command per %0.1f cycles",
                      STALL_SERIAL, 1.0 / alone_rate));

    // The missing function and the backlogged ones join
    fork
      feed_miss(STALL_MISSING, 1, 0);
    join_none
    for (int f = STALL_MISSING + 1; f < nf; f++) begin
      automatic int fn = f;
      sent[fn] = 0;
      fork
        feed_full(fn, 1, 1, EXPR_BLOCKS, 64);
      join_none
    end
    first = env.be.cmd_func_log.size() + STALL_WARM;
    while (env.be.cmd_func_log.size() < first) cycles(64);
    stop = first + window;
    for (int f = 0; f < nf; f++) begin
      bytes_first[f] = env.be.xfer_bytes_by_func.exists(f) ? env.be.xfer_bytes_by_func[f] : 0;
      empty_before[f] = host.fns[f].sqs[1].empty_count;
    end
    bytes_start = cyc;
    while (env.be.cmd_func_log.size() < stop) begin
      cycles(64);
      samples++;
      if (open_transfers(STALL_MISSING) > 0) open_samples++;
      foreach (env.ats.held_q[i])
      if (int'(env.ats.held_q[i].msg.func) == STALL_MISSING) begin
        held_samples++;
        break;
      end
    end
    span = env.be.cmd_cycle_log[stop-1] - env.be.cmd_cycle_log[first];
    tb_info($sformatf(
            "serial_beside_stalled: commands %0d to %0d in %0d cycles, f%0d had a transfer open at %0d and a translation held at %0d of %0d samples",
            first, stop - 1, span, STALL_MISSING, open_samples, held_samples, samples));

    for (int f = 0; f < nf; f++) begin
      counts[f] = 0;
      bytes_moved[f] =
          env.be.xfer_bytes_by_func.exists(f) ? env.be.xfer_bytes_by_func[f] - bytes_first[f] : 0;
      bytes_total += bytes_moved[f];
    end
    serial_rate = real'(bytes_moved[STALL_SERIAL]) / real'(cyc - bytes_start);
    for (int i = first; i < stop; i++) counts[env.be.cmd_func_log[i]]++;
    for (int f = 0; f < nf; f++)
      tb_info($sformatf(
              "serial_beside_stalled: f%0d dispatched %0d of %0d commands, moved %0d bytes (%0.2f%% of the bytes moved, %0.2f B/cycle)",
              f, counts[f], window, bytes_moved[f],
              100.0 * real'(bytes_moved[f]) / real'(bytes_total),
              real'(bytes_moved[f]) / real'(cyc - bytes_start)));

    // The load was there
    for (int f = 0; f < nf; f++)
      if (f != STALL_MISSING)
        tb_check(host.fns[f].sqs[1].empty_count == empty_before[f], $sformatf(
                 "serial_beside_stalled: f%0d SQ ran empty at cycle %0d inside the measurement", f,
                 host.fns[f].sqs[1].empty_cycle));
    tb_check(open_samples >= samples * 9 / 10 && held_samples > 0, $sformatf(
             "serial_beside_stalled: f%0d had a transfer open at only %0d and a translation held at %0d of %0d samples",
             STALL_MISSING, open_samples, held_samples, samples));

    // The serial function against its share
    share = real'(window) / real'(nf);
    capacity = alone_rate * real'(span);
    want = (capacity < share) ? capacity : share;
    tb_info($sformatf(
            "serial_beside_stalled: f%0d share %0.1f commands, %0.1f at its rate alone, %0.2f%% off the smaller",
            STALL_SERIAL, share, capacity, 100.0 * (real'(counts[STALL_SERIAL]) - want) / want));
    tb_check(real'(counts[STALL_SERIAL]) >= (1.0 - EXPR_TOLERANCE) * want, $sformatf(
             "serial_beside_stalled: f%0d, one XFER at a time, dispatched %0d of %0d commands beside a stalled function, share %0.1f, %0.1f at its rate alone, target within 5%% of the smaller",
             STALL_SERIAL, counts[STALL_SERIAL], window, share, capacity));

    // The serial function against its share of the link
    link_share = link / real'(nf);
    alone_bytes = alone_rate * real'(EXPR_BLOCKS * knobs.lba_size);
    want = (alone_bytes < link_share) ? alone_bytes : link_share;
    tb_info($sformatf(
            "serial_beside_stalled: f%0d moved %0.2f B/cycle, link share %0.2f B/cycle, %0.2f B/cycle at its rate alone",
            STALL_SERIAL, serial_rate, link_share, alone_bytes));
    tb_check(serial_rate >= (1.0 - EXPR_TOLERANCE) * want, $sformatf(
             "serial_beside_stalled: f%0d, one XFER at a time, moved %0.2f B/cycle beside a stalled function, link share %0.2f B/cycle, %0.2f B/cycle at its rate alone, target within 5%% of the smaller",
             STALL_SERIAL, serial_rate, link_share, alone_bytes));

    feeding = 0;
    env.ats.hold_of.delete(STALL_MISSING);
    env.be.serial_xfer.delete();
    flr_all(0, nf - 1, 200000);
    tb_info("serial_beside_stalled: every function reset");
  endtask

  // serial_alone

  // With nothing else active every XFER of the serial function is express and takes a reserved
  // context at once, and the back end sends the next XFER in the cycle of the XFER_DONE. So one
  // command should take no longer than one XFER of the same function at queue depth 1.
  task t_serial_alone();
    host_cmd reference[$];
    longint xfer_sum = 0;
    longint serial_sum = 0;
    int serial_xfers = 0;
    real predicted;
    real rate;
    real per_command;
    longint unsigned start_cycle;

    knobs.be_latency = 0;
    knobs.lba_size = 512;
    setup_fn(ALONE_FN, 1, 128, 128);

    // Queue depth 1 reference
    for (int i = 0; i < ALONE_REFERENCE; i++) begin
      host_cmd c = host.io_cmd(ALONE_FN, 1, 1, rng.range(0, 1 << 20), EXPR_BLOCKS);
      host.submit(c);
      host.wait_done(c, 100000);
      tb_check(c.status == ST_SUCCESS && c.xfer_cycle >= 0 && c.xfer_done_cycle >= 0, $sformatf(
               "serial_alone: reference cid %0d status 0x%0h, XFER %0d, XFER_DONE %0d", c.cid,
               c.status, c.xfer_cycle, c.xfer_done_cycle));
      xfer_sum += c.xfer_done_cycle - c.xfer_cycle;
    end
    predicted = real'(xfer_sum) / real'(ALONE_REFERENCE);

    // One XFER at a time with the SQ kept full
    env.be.serial_xfer[ALONE_FN] = 1;
    feeding = 1;
    recording = 1;
    sent[ALONE_FN] = 0;
    fork
      feed_full(ALONE_FN, 1, 1, EXPR_BLOCKS, 64);
    join_none
    completion_rate(ALONE_FN, 128, 100000, "serial_alone", rate);
    start_cycle = cyc;
    completion_rate(ALONE_FN, ALONE_COMMANDS, 400000, "serial_alone", rate);
    per_command = 1.0 / rate;
    foreach (made[i])
    if (made[i].done && made[i].xfer_cycle >= longint'(start_cycle)) begin
      serial_sum += made[i].xfer_done_cycle - made[i].xfer_cycle;
      serial_xfers++;
    end
    tb_info($sformatf(
            "serial_alone: f%0d one XFER at a time took %0.1f cycles per command, XFER to XFER_DONE mean %0.1f over %0d, at queue depth 1 %0.1f over %0d",
            ALONE_FN, per_command, real'(serial_sum) / real'(serial_xfers), serial_xfers, predicted,
            ALONE_REFERENCE));
    tb_check(per_command <= (1.0 + EXPR_TOLERANCE) * predicted, $sformatf(
             "serial_alone: f%0d alone with one XFER at a time took %0.1f cycles per 4 KiB read, %0.1f per XFER at queue depth 1, allowance 5%%",
             ALONE_FN, per_command, predicted));

    feeding = 0;
    recording = 0;
    made.delete();
    env.be.serial_xfer.delete();
    flr_all(ALONE_FN, ALONE_FN, 200000);
    tb_info("serial_alone: function reset");
  endtask

  // qd1_beside_serial

  task mwr_watch();
    bit [TLP_W-1:0] tx;
    forever begin
      @(posedge vif.clk);
      tx = vif.pcie_tx_data;
      if (vif.pcie_tx_valid && vif.pcie_tx_ready && vif.pcie_tx_sop &&
          (tx[31:24] == TLP_MWR32 || tx[31:24] == TLP_MWR64)) begin
        if (env.pcie.rid_of.exists(PROBE_FN) && tx[63:48] == env.pcie.rid_of[PROBE_FN])
          probe_writes_tx.push_back(longint'(cyc));
        if (env.pcie.rid_of.exists(BESIDE_SERIAL) && tx[63:48] == env.pcie.rid_of[BESIDE_SERIAL])
          serial_writes_tx.push_back(longint'(cyc));
      end
    end
  endtask

  // Function 4 alternates 4 KiB reads and writes at queue depth 1
  task serial_probe_phase(string what, int count, output longint reads[$],
                          output longint writes[$], output longint dispatch[$],
                          output longint read_xfer[$], output longint write_xfer[$],
                          output longint mwr_start[$], output longint serial_between[$],
                          output int open_at_probe[int]);
    for (int f = 0; f <= BESIDE_SERIAL; f++) open_at_probe[f] = 0;
    for (int i = 0; i < count; i++) begin
      bit to_host = (i % 2 == 0);
      host_cmd c = probe_cmd(to_host);
      cycles(int'(rng.range(50, 150)));
      for (int f = 0; f <= BESIDE_SERIAL; f++) if (open_transfers(f) > 0) open_at_probe[f]++;
      probe_writes_tx.delete();
      serial_writes_tx.delete();
      host.submit(c);
      host.wait_done(c, BESIDE_LIMIT);
      tb_check(c.status == ST_SUCCESS, $sformatf(
               "qd1_beside_serial %s: f%0d cid %0d %s ended with status 0x%0h", what, PROBE_FN,
               c.cid, to_host ? string'("read") : string'("write"), c.status));
      tb_check(c.db_cycle >= 0 && c.dispatch_cycle >= 0 && c.fetch_mrd_cycle >= 0 &&
                   c.fetch_cpl_cycle >= 0 && c.xfer_cycle >= 0 && c.xfer_done_cycle >= 0 &&
                   c.cqe_sop_cycle >= 0,
               $sformatf("qd1_beside_serial %s: latency probe points missing for f%0d cid %0d",
                         what, PROBE_FN, c.cid));
      dispatch.push_back(c.dispatch_cycle - c.db_cycle - (c.fetch_cpl_cycle - c.fetch_mrd_cycle));
      if (to_host) begin
        longint data[$] = probe_writes_tx.find(t) with (t >= c.xfer_cycle && t < c.cqe_sop_cycle);
        longint serial[$];
        tb_check(data.size() > 0, $sformatf(
                 "qd1_beside_serial %s: no data MWr seen for f%0d cid %0d", what, PROBE_FN, c.cid));
        serial = serial_writes_tx.find(t) with (t >= c.xfer_cycle && t <= data[$]);
        reads.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
        read_xfer.push_back(c.xfer_done_cycle - c.xfer_cycle);
        mwr_start.push_back(data[0] - c.xfer_cycle);
        serial_between.push_back(serial.size());
      end else begin
        writes.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
        write_xfer.push_back(c.xfer_done_cycle - c.xfer_cycle);
      end
    end
  endtask

  function void report_serial_probe(string what, longint reads[$], longint writes[$],
                                    longint dispatch[$], longint read_xfer[$],
                                    longint write_xfer[$], longint mwr_start[$],
                                    longint serial_between[$]);
    tb_info($sformatf(
            "qd1_beside_serial %s: f%0d COMMAND to CQE p50 %0.0f p99 %0.0f for reads, p50 %0.0f p99 %0.0f for writes, doorbell to COMMAND p50 %0.0f p99 %0.0f, over %0d reads and %0d writes",
            what, PROBE_FN, percentile(reads, 0.5), percentile(reads, 0.99),
            percentile(writes, 0.5), percentile(writes, 0.99), percentile(dispatch, 0.5),
            percentile(dispatch, 0.99), reads.size(), writes.size()));
    tb_info($sformatf(
            "qd1_beside_serial %s: f%0d XFER to XFER_DONE p50 %0.0f p99 %0.0f for reads, p50 %0.0f p99 %0.0f for writes, read XFER to first MWr p50 %0.0f p99 %0.0f, f%0d MWr from a read XFER to its last MWr p50 %0.0f p99 %0.0f",
            what, PROBE_FN, percentile(read_xfer, 0.5), percentile(read_xfer, 0.99),
            percentile(write_xfer, 0.5), percentile(write_xfer, 0.99), percentile(mwr_start, 0.5),
            percentile(mwr_start, 0.99), BESIDE_SERIAL, percentile(serial_between, 0.5),
            percentile(serial_between, 0.99)));
  endfunction

  // Function 4 at queue depth 1 alone, then beside functions 0 to 2, which keep 64 reads each in
  // flight, and function 3, which keeps 64 reads in flight and has one XFER at a time. The load
  // is reads only, so a slow write of function 4 comes from the serial function and the shares
  // and not from bulk host reads.
  task t_qd1_beside_serial();
    longint alone_reads[$];
    longint alone_writes[$];
    longint alone_dispatch[$];
    longint beside_reads[$];
    longint beside_writes[$];
    longint beside_dispatch[$];
    longint alone_read_xfer[$];
    longint alone_write_xfer[$];
    longint beside_read_xfer[$];
    longint beside_write_xfer[$];
    longint alone_mwr_start[$];
    longint alone_between[$];
    longint beside_mwr_start[$];
    longint beside_between[$];
    int alone_open[int];
    int beside_open[int];
    longint unsigned cqes_before[int];
    longint unsigned start;
    longint unsigned span;
    int probes = BESIDE_PROBES;
    real alone_p99;
    real beside_p99;

    void'($value$plusargs("probe_count=%d", probes));
    knobs.host_rt_jitter = 0;
    knobs.lba_size = 512;
    for (int f = 0; f <= PROBE_FN; f++) set_weight(f, 1);
    setup_range(0, BESIDE_SERIAL, 1, 128, 128);
    setup_fn(PROBE_FN, 1);
    probe_base = host.fns[PROBE_FN].next_page + 64'h10_0000;
    fork
      mwr_watch();
    join_none

    // Warm function 4's queues and data pages
    for (int i = 0; i < 64; i++) begin
      host_cmd c = probe_cmd(i % 2 == 0);
      host.submit(c);
      host.wait_done(c, BESIDE_LIMIT);
    end

    // Function 4 alone
    serial_probe_phase("alone", probes, alone_reads, alone_writes, alone_dispatch,
                       alone_read_xfer, alone_write_xfer, alone_mwr_start, alone_between,
                       alone_open);
    report_serial_probe("alone", alone_reads, alone_writes, alone_dispatch, alone_read_xfer,
                        alone_write_xfer, alone_mwr_start, alone_between);

    // The load starts and every function of it gets a transfer open
    env.be.serial_xfer[BESIDE_SERIAL] = 1;
    feeding = 1;
    for (int f = 0; f <= BESIDE_SERIAL; f++) begin
      automatic int fn = f;
      fork
        feed_depth(fn, 1, 1, EXPR_BLOCKS, FLOOD_DEPTH);
      join_none
    end
    start = cyc;
    for (int f = 0; f <= BESIDE_SERIAL; f++)
      while (open_transfers(f) == 0) begin
        cycles(16);
        if (cyc - start > 100000)
          tb_fail($sformatf(
                  "qd1_beside_serial: f%0d had no transfer open 100000 cycles after its load started",
                  f));
      end
    cycles(BESIDE_SETTLE);

    // Function 4 beside them
    for (int f = 0; f <= BESIDE_SERIAL; f++) cqes_before[f] = host.io_cqes(f);
    start = cyc;
    serial_probe_phase("beside", probes, beside_reads, beside_writes, beside_dispatch,
                       beside_read_xfer, beside_write_xfer, beside_mwr_start, beside_between,
                       beside_open);
    span = cyc - start;
    report_serial_probe("beside", beside_reads, beside_writes, beside_dispatch, beside_read_xfer,
                        beside_write_xfer, beside_mwr_start, beside_between);
    for (int f = 0; f <= BESIDE_SERIAL; f++)
      tb_info($sformatf(
              "qd1_beside_serial: f%0d%s completed %0d reads in %0d cycles and had a transfer open at %0d of %0d f%0d doorbells",
              f, (f == BESIDE_SERIAL) ? string'(" (one XFER at a time)") : string'(""),
              host.io_cqes(f) - cqes_before[f], span, beside_open[f], probes, PROBE_FN));

    // Dispatch against the requirement, COMMAND to CQE against the run alone
    beside_p99 = percentile(beside_dispatch, 0.99);
    tb_check(beside_p99 <= LOADED_DISPATCH_TARGET, $sformatf(
             "qd1_beside_serial: f%0d doorbell to COMMAND p99 %0.0f cycles beside a serial function, target %0d",
             PROBE_FN, beside_p99, LOADED_DISPATCH_TARGET));
    alone_p99 = percentile(alone_writes, 0.99);
    beside_p99 = percentile(beside_writes, 0.99);
    tb_check(beside_p99 <= alone_p99 + COMPLETION_MARGIN, $sformatf(
             "qd1_beside_serial: f%0d 4 KiB write at queue depth 1, COMMAND to CQE p99 %0.0f beside a serial function, %0.0f alone, allowance %0d",
             PROBE_FN, beside_p99, alone_p99, COMPLETION_MARGIN));
    alone_p99 = percentile(alone_reads, 0.99);
    beside_p99 = percentile(beside_reads, 0.99);
    tb_check(beside_p99 <= alone_p99 + COMPLETION_MARGIN, $sformatf(
             "qd1_beside_serial: f%0d 4 KiB read at queue depth 1, COMMAND to CQE p99 %0.0f beside a serial function, %0.0f alone, allowance %0d",
             PROBE_FN, beside_p99, alone_p99, COMPLETION_MARGIN));

    // The load was there
    for (int f = 0; f <= BESIDE_LAST_BULK; f++)
      tb_check(beside_open[f] >= probes * 9 / 10, $sformatf(
               "qd1_beside_serial: f%0d had a transfer open at only %0d of %0d f%0d doorbells", f,
               beside_open[f], probes, PROBE_FN));
    tb_check(host.io_cqes(BESIDE_SERIAL) > cqes_before[BESIDE_SERIAL], $sformatf(
             "qd1_beside_serial: serial f%0d completed no command beside f%0d", BESIDE_SERIAL,
             PROBE_FN));

    // The serial back end stays on for the drain, because the XFERs it holds back are released
    // only by the XFER_DONE of the one before
    feeding = 0;
    env.drain(400000, "qd1_beside_serial");
    env.be.serial_xfer.delete();
  endtask
endclass
