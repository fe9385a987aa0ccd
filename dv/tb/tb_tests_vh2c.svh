// Queue-depth-1 latency beside other functions' transfers in both directions

// Latencies of one phase of the queue-depth-1 function
class qd1_figures;
  longint reads[$];
  longint writes[$];
  longint read_xfer[$];
  longint write_xfer[$];
  longint dispatch[$];
  // Where a transfer's time goes at the ports: for a read the start and spread of its data
  // MWr, for a write the start and spread of its data MRd and the wait for their last completion
  longint mwr_start[$];
  longint mwr_spread[$];
  longint mrd_start[$];
  longint mrd_spread[$];
  longint cpl_wait[$];
endclass

class tb_tests_vh2c extends tb_tests_atc;
  // Functions 0 and 1 read, 2 and 3 write, function 4 is measured at queue depth 1
  localparam int LOAD_FIRST = 0;
  localparam int LOAD_LAST = 3;
  localparam int PROBE_FN = 4;
  // 200 commands in each direction
  localparam int PROBE_COUNT = 400;
  localparam int PROBE_LIMIT = 400000;
  localparam int SETTLE = 8192;

  longint unsigned probe_base;
  // Function 4 doorbells at which each loaded function had a transfer open in the back end
  int open_at[int];
  // Function 4's MWr, data MRd and data completions at the ports, by the cycle of their sop beat
  longint probe_mwr[$];
  longint probe_mrd[$];
  longint probe_cpl[$];

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "qd1_beside_flood": t_qd1_beside_flood(name, 4096);
      "qd1_beside_flood_big": t_qd1_beside_flood(name, 131072);
      default: found = 0;
    endcase
  endtask

  function bit load_to_host(int f);
    return f < 2;
  endfunction

  // Function 4's command on one of its four reused pages. Rewinding the allocator keeps every
  // command inside them, as the gap it leaves is 0 to 3 pages.
  function host_cmd probe_cmd(bit to_host);
    host.fns[PROBE_FN].next_page = probe_base;
    return host.io_cmd(PROBE_FN, 1, to_host, rng.range(0, 1 << 20), 4096 / int'(knobs.lba_size));
  endfunction

  // Transfers of a function that the back end has asked for and the block has not answered
  function int open_transfers(int f);
    int open = 0;
    foreach (env.be.tags[t])
    if (env.be.tags[t].busy && env.be.tags[t].func == f && env.be.tags[t].xfer_out) open++;
    return open;
  endfunction

  task port_watch();
    bit [TLP_W-1:0] tx;
    bit [TLP_W-1:0] rx;
    forever begin
      @(posedge vif.clk);
      tx = vif.pcie_tx_data;
      rx = vif.pcie_rx_data;
      if (vif.pcie_tx_valid && vif.pcie_tx_ready && vif.pcie_tx_sop &&
          env.pcie.rid_of.exists(PROBE_FN) && tx[63:48] == env.pcie.rid_of[PROBE_FN]) begin
        if (tx[31:24] == TLP_MWR32 || tx[31:24] == TLP_MWR64)
          probe_mwr.push_back(longint'(cyc));
        if ((tx[31:24] == TLP_MRD32 || tx[31:24] == TLP_MRD64) && tx[47:40] >= DATA_TAG_BASE)
          probe_mrd.push_back(longint'(cyc));
      end
      if (vif.pcie_rx_valid && vif.pcie_rx_ready && vif.pcie_rx_sop &&
          int'(vif.pcie_rx_func) == PROBE_FN && rx[31:24] == TLP_CPLD && rx[79:72] >= DATA_TAG_BASE)
        probe_cpl.push_back(longint'(cyc));
    end
  endtask

  // Function 4 alternates reads and writes, one command at a time
  task probe_phase(string what, qd1_figures figures);
    open_at.delete();
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++) open_at[f] = 0;
    for (int i = 0; i < PROBE_COUNT; i++) begin
      bit to_host = (i % 2 == 0);
      host_cmd c = probe_cmd(to_host);
      cycles(int'(rng.range(50, 150)));
      for (int f = LOAD_FIRST; f <= LOAD_LAST; f++) if (open_transfers(f) > 0) open_at[f]++;
      probe_mwr.delete();
      probe_mrd.delete();
      probe_cpl.delete();
      host.submit(c);
      host.wait_done(c, PROBE_LIMIT);
      tb_check(c.status == ST_SUCCESS, $sformatf(
               "%s: f%0d cid %0d %s ended with status 0x%0h", what, PROBE_FN, c.cid,
               to_host ? string'("read") : string'("write"), c.status));
      tb_check(c.db_cycle >= 0 && c.dispatch_cycle >= 0 && c.fetch_mrd_cycle >= 0 &&
                   c.fetch_cpl_cycle >= 0 && c.xfer_cycle >= 0 && c.xfer_done_cycle >= 0 &&
                   c.cqe_sop_cycle >= 0,
               $sformatf("%s: latency probe points missing for f%0d cid %0d", what, PROBE_FN,
                         c.cid));
      figures.dispatch.push_back(c.dispatch_cycle - c.db_cycle -
                                 (c.fetch_cpl_cycle - c.fetch_mrd_cycle));
      if (to_host) begin
        longint data[$] = probe_mwr.find(t) with (t >= c.xfer_cycle && t < c.cqe_sop_cycle);
        tb_check(data.size() > 0, $sformatf("%s: no data MWr seen for f%0d cid %0d", what,
                                            PROBE_FN, c.cid));
        figures.reads.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
        figures.read_xfer.push_back(c.xfer_done_cycle - c.xfer_cycle);
        figures.mwr_start.push_back(data[0] - c.xfer_cycle);
        figures.mwr_spread.push_back(data[$] - data[0]);
      end else begin
        tb_check(probe_mrd.size() > 0 && probe_cpl.size() > 0, $sformatf(
                 "%s: no data MRd or completion seen for f%0d cid %0d", what, PROBE_FN, c.cid));
        figures.writes.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
        figures.write_xfer.push_back(c.xfer_done_cycle - c.xfer_cycle);
        figures.mrd_start.push_back(probe_mrd[0] - c.xfer_cycle);
        figures.mrd_spread.push_back(probe_mrd[$] - probe_mrd[0]);
        figures.cpl_wait.push_back(probe_cpl[$] - probe_mrd[$]);
      end
    end
  endtask

  function void report_probe(string test, string what, qd1_figures figures);
    tb_info($sformatf(
            "%s %s: f%0d COMMAND to CQE p50 %0.0f p99 %0.0f for reads, p50 %0.0f p99 %0.0f for writes, XFER to XFER_DONE p99 %0.0f for reads, %0.0f for writes, doorbell to COMMAND p99 %0.0f, over %0d reads and %0d writes",
            test,
            what,
            PROBE_FN,
            percentile(figures.reads, 0.5),
            percentile(figures.reads, 0.99),
            percentile(figures.writes, 0.5),
            percentile(figures.writes, 0.99),
            percentile(figures.read_xfer, 0.99),
            percentile(figures.write_xfer, 0.99),
            percentile(figures.dispatch, 0.99),
            figures.reads.size(),
            figures.writes.size()
            ));
    tb_info($sformatf(
            "%s %s: f%0d reads XFER to first MWr p99 %0.0f, first to last MWr p99 %0.0f, writes XFER to first MRd p99 %0.0f, first to last MRd p99 %0.0f, last MRd to last completion p99 %0.0f",
            test,
            what,
            PROBE_FN,
            percentile(figures.mwr_start, 0.99),
            percentile(figures.mwr_spread, 0.99),
            percentile(figures.mrd_start, 0.99),
            percentile(figures.mrd_spread, 0.99),
            percentile(figures.cpl_wait, 0.99)
            ));
  endfunction

  // Function 4 at queue depth 1 alone, then beside functions 0 to 3, which keep 64 commands of
  // load_bytes each in flight
  task t_qd1_beside_flood(string test, int load_bytes);
    qd1_figures alone = new();
    qd1_figures beside = new();
    longint unsigned cqes_before[int];
    longint unsigned start;
    longint unsigned tx_before;
    longint unsigned rx_before;
    longint unsigned span;
    longint unsigned to_host_bytes = 0;
    longint unsigned to_ctrl_bytes = 0;
    real link = real'(knobs.link_rate_x8) / 8.0;
    real to_host_rate;
    real to_ctrl_rate;
    real alone_p99;
    real beside_p99;
    bit big = (load_bytes > 4096);

    knobs.host_rt_jitter = 0;
    host.fill_reads = !big;
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++) setup_fn(f, 1, 128, 128);
    setup_fn(PROBE_FN, 1);
    fork
      port_watch();
    join_none
    probe_base = host.fns[PROBE_FN].next_page + 64'h10_0000;

    // Warm function 4's queues and data pages
    for (int i = 0; i < 64; i++) begin
      host_cmd c = probe_cmd(i % 2 == 0);
      host.submit(c);
      host.wait_done(c, PROBE_LIMIT);
    end

    // Function 4 alone
    probe_phase("alone", alone);
    report_probe(test, "alone", alone);

    // Functions 0 to 3 load the block until each has a transfer open, and then some more
    feeding = 1;
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++) begin
      automatic int fn = f;
      automatic int kind = load_to_host(f) ? 1 : 2;
      fork
        feed_depth(fn, 1, kind, load_bytes / int'(knobs.lba_size), FLOOD_DEPTH);
      join_none
    end
    start = cyc;
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++)
      while (open_transfers(f) == 0) begin
        cycles(16);
        if (cyc - start > 100000)
          tb_fail($sformatf("f%0d had no transfer open 100000 cycles after its load started", f));
      end
    cycles(SETTLE);

    // Function 4 beside them
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++) cqes_before[f] = host.io_cqes(f);
    tx_before = env.pcie.tx_payload_bytes;
    rx_before = env.pcie.cpl_bytes_sent;
    start = cyc;
    probe_phase("beside", beside);
    span = cyc - start;
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++) begin
      longint unsigned bytes = (host.io_cqes(f) - cqes_before[f]) * longint'(load_bytes);
      if (load_to_host(f)) to_host_bytes += bytes;
      else to_ctrl_bytes += bytes;
    end
    to_host_rate = real'(to_host_bytes) / real'(span);
    to_ctrl_rate = real'(to_ctrl_bytes) / real'(span);
    report_probe(test, $sformatf("beside f%0d to f%0d at queue depth %0d with %0d KiB commands",
                                 LOAD_FIRST, LOAD_LAST, FLOOD_DEPTH, load_bytes / 1024), beside);
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++)
      tb_info($sformatf(
              "%s: f%0d completed %0d %s in %0d cycles and had a transfer open at %0d of %0d f%0d doorbells",
              test, f, host.io_cqes(f) - cqes_before[f],
              load_to_host(f) ? string'("reads") : string'("writes"),
              span, open_at[f], PROBE_COUNT, PROBE_FN));
    tb_info($sformatf(
            "%s: load %0.2f B/cycle to the host and %0.2f B/cycle from it (%0.1f%% and %0.1f%% of the link payload rate %0.2f B/cycle), TX payload %0.2f B/cycle, RX completion payload %0.2f B/cycle",
            test,
            to_host_rate,
            to_ctrl_rate,
            100.0 * to_host_rate / link,
            100.0 * to_ctrl_rate / link,
            link,
            real'(env.pcie.tx_payload_bytes - tx_before) / real'(span),
            real'(env.pcie.cpl_bytes_sent - rx_before) / real'(span)
            ));

    // COMMAND to CQE in each direction against the run alone
    alone_p99 = percentile(alone.writes, 0.99);
    beside_p99 = percentile(beside.writes, 0.99);
    tb_check(beside_p99 <= alone_p99 + COMPLETION_MARGIN, $sformatf(
             "f%0d 4 KiB write at queue depth 1, COMMAND to CQE p99 %0.0f beside f%0d to f%0d at queue depth %0d with %0d KiB commands, %0.0f alone, allowance %0d",
             PROBE_FN, beside_p99, LOAD_FIRST, LOAD_LAST, FLOOD_DEPTH, load_bytes / 1024,
             alone_p99, COMPLETION_MARGIN));
    alone_p99 = percentile(alone.reads, 0.99);
    beside_p99 = percentile(beside.reads, 0.99);
    tb_check(beside_p99 <= alone_p99 + COMPLETION_MARGIN, $sformatf(
             "f%0d 4 KiB read at queue depth 1, COMMAND to CQE p99 %0.0f beside f%0d to f%0d at queue depth %0d with %0d KiB commands, %0.0f alone, allowance %0d",
             PROBE_FN, beside_p99, LOAD_FIRST, LOAD_LAST, FLOOD_DEPTH, load_bytes / 1024,
             alone_p99, COMPLETION_MARGIN));

    // The load was there in both directions. A block that met the latency by holding the load
    // back would fail here, so each direction must carry at least half the link payload rate, and
    // long reads must fill the link as the throughput target asks.
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++)
      tb_check(open_at[f] >= PROBE_COUNT * 9 / 10, $sformatf(
               "f%0d had a transfer open at only %0d of %0d f%0d doorbells", f, open_at[f],
               PROBE_COUNT, PROBE_FN));
    tb_check(to_host_rate >= 0.5 * link && to_ctrl_rate >= 0.5 * link, $sformatf(
             "the load moved %0.2f B/cycle to the host and %0.2f B/cycle from it, below half the link payload rate %0.2f B/cycle",
             to_host_rate, to_ctrl_rate, link));
    if (big)
      tb_check(to_host_rate >= 0.9 * link, $sformatf(
               "the 128 KiB reads of the load moved %0.2f B/cycle, %0.1f%% of the link payload rate, target 90%%",
               to_host_rate, 100.0 * to_host_rate / link));

    // The 128 KiB load is reset, because draining 256 long commands would take some 400,000 cycles
    feeding = 0;
    if (big) flr_all(LOAD_FIRST, LOAD_LAST, 400000);
    else env.drain(400000, test);
  endtask
endclass
