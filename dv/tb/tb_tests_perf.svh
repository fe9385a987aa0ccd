// Throughput, latency, fair-share and FLR containment tests

class tb_tests_perf extends tb_tests;
  // A full latency run ends after this many cycles per command, about twice what a command takes
  // when it meets the target
  localparam longint FULL_CYCLES_PER_CMD = 2000;

  bit feeding;
  int sent[int];
  int setups_left;
  // Commands the feeders made while recording is on
  bit recording;
  host_cmd made[$];

  // Port activity over a measured window
  bit monitoring;
  longint unsigned tx_beats;
  longint unsigned tx_stalls;
  longint unsigned tx_idle;
  longint unsigned samples;
  longint unsigned host_reads_sum;
  longint unsigned be_inflight_sum;

  // Functions that carry the load
  bit loaded[int];

  // I/O commands between their SQE read and their CQE, summed over functions and sampled
  bit inflight_on;
  longint unsigned inflight_sum;
  longint unsigned inflight_samples;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "fairness": t_fairness(0);
      "fairness_link": t_fairness(1);
      "fairness_backend": t_fairness(2);
      "throughput_read_4k": t_throughput(1, 8, 64, 1024, 2048);
      "throughput_read_128k": t_throughput_large(1, 256, 64);
      "throughput_write_4k": t_throughput(0, 8, 64, 1024, 2048);
      "throughput_write_128k": t_throughput_large(0, 256, 4);
      "latency_idle": t_latency_idle();
      "latency_loaded": t_latency_loaded(1);
      "latency_loaded_backend": t_latency_loaded(2);
      "latency_loaded_backend_hold": t_latency_loaded(3);
      "latency_loaded_admin": t_latency_loaded(4);
      "flr_containment": t_flr_containment(8, 100000);
      "flr_containment_full": t_flr_containment(TB_NUM_FUNC - 1, 300000);
      "flr_crowd": t_flr_crowd();
      default: found = 0;
    endcase
  endtask

  // Set up functions first to last in parallel, nq pairs each
  task setup_range(int first, int last, int nq, int sq_entries, int cq_entries);
    setups_left = last - first + 1;
    for (int f = first; f <= last; f++) begin
      automatic int fn = f;
      fork
        begin
          setup_fn(fn, nq, sq_entries, cq_entries);
          setups_left--;
        end
      join_none
    end
    while (setups_left > 0) cycles(16);
  endtask

  task set_weight(int f, int weight);
    env.be.apb_write(16'h1000 + 16'h40 * f + 16'h04, {13'h0, 3'd7, 12'h0, 4'(weight)});
  endtask

  function host_cmd make_cmd(int f, int sqid, int kind, int blocks);
    host_cmd c;
    case (kind)
      0: c = host.flush_cmd(f, sqid);
      1: c = host.io_cmd(f, sqid, 1, rng.range(0, 1 << 20), blocks);
      default: c = host.io_cmd(f, sqid, 0, rng.range(0, 1 << 20), blocks);
    endcase
    if (recording) made.push_back(c);
    return c;
  endfunction

  // Keep an SQ topped up: SQEs are written ahead and the doorbell is rung once per batch
  task feed_full(int f, int sqid, int kind, int blocks, int batch);
    host_sq sq = host.fns[f].sqs[sqid];
    while (feeding) begin
      int room = (sq.head - sq.tail - 1 + sq.entries) % sq.entries;
      if (room >= batch) begin
        for (int i = 0; i < batch; i++) host.submit(make_cmd(f, sqid, kind, blocks), 0);
        sent[f] += batch;
        host.ring_sq(f, sqid);
      end else begin
        // One timed wait of 8 clock periods (2 time units each) in place of eight edge waits,
        // because 64 feeders woken on every edge cost several percent of the run. The feeder only
        // touches testbench queues, so where it wakes within the cycle does not matter.
        #16;
      end
    end
  endtask

  // Keep qd commands of one SQ outstanding, counted from the CQEs that landed on its CQ
  task feed_depth(int f, int sqid, int kind, int blocks, int qd);
    host_sq sq = host.fns[f].sqs[sqid];
    host_cq cq = host.fns[f].cqs[sq.cqid];
    longint unsigned base = cq.cqes;
    int count = 0;
    while (feeding && !halted.exists(f)) begin
      int inflight = count - int'(cq.cqes - base);
      if (inflight < qd) begin
        for (int i = inflight; i < qd; i++) host.submit(make_cmd(f, sqid, kind, blocks), 0);
        count += qd - inflight;
        host.ring_sq(f, sqid);
      end
      cycles(4);
    end
  endtask

  // Queue depth qd, or with keep_full set the whole SQ written ahead in batches of qd
  function void start_feeders(int first, int last, int kind, int blocks, int qd,
                              bit keep_full = 0);
    feeding = 1;
    for (int f = first; f <= last; f++) begin
      automatic int fn = f;
      sent[fn] = 0;
      fork
        if (keep_full) feed_full(fn, 1, kind, blocks, qd);
        else feed_depth(fn, 1, kind, blocks, qd);
      join_none
    end
  endfunction

  task inflight_monitor(int first, int last);
    while (feeding) begin
      cycles(64);
      if (!inflight_on) continue;
      for (int f = first; f <= last; f++)
        if (host.io_sqes_fetched.exists(f)) inflight_sum += host.io_sqes_fetched[f] - host.io_cqes(f);
      inflight_samples++;
    end
  endtask

  task port_monitor();
    forever begin
      @(posedge vif.clk);
      if (!monitoring) continue;
      if (vif.pcie_tx_valid && vif.pcie_tx_ready) tx_beats++;
      else if (vif.pcie_tx_valid) tx_stalls++;
      else tx_idle++;
      if (cyc % 64 == 0) begin
        samples++;
        host_reads_sum += env.pcie.reads_by_id.size();
        be_inflight_sum += env.be.commands - env.be.completes;
      end
    end
  endtask

  // CQE and MSI-X payload that the host has seen, taken out of the TX payload count
  function longint unsigned host_message_bytes();
    longint unsigned bytes = 0;
    foreach (host.fns[f]) begin
      foreach (host.fns[f].cqs[q]) bytes += 16 * host.fns[f].cqs[q].cqes;
      foreach (host.fns[f].msix_count[v]) bytes += 4 * longint'(host.fns[f].msix_count[v]);
    end
    return bytes;
  endfunction

  // Reset every function at once, so a test need not drain thousands of long commands
  task flr_all(int first, int last, int limit);
    longint unsigned start;
    int done_before[int];
    for (int f = first; f <= last; f++) begin
      halted[f] = 1;
      done_before[f] = env.pcie.flr_done_count.exists(f) ? env.pcie.flr_done_count[f] : 0;
    end
    @(negedge vif.clk);
    for (int f = first; f <= last; f++) vif.fn_flr_req[f] = 1'b1;
    @(negedge vif.clk);
    for (int f = first; f <= last; f++) vif.fn_flr_req[f] = 1'b0;
    start = cyc;
    for (int f = first; f <= last; f++) begin
      while (!env.pcie.flr_done_count.exists(f) || env.pcie.flr_done_count[f] == done_before[f]) begin
        cycles(16);
        if (cyc - start > limit) tb_fail($sformatf("f%0d FLR not done in %0d cycles", f, limit));
      end
    end
    for (int f = first; f <= last; f++) host.forget_fn(f);
  endtask

  function real percentile(longint values[$], real p);
    longint sorted[$] = values;
    int idx;
    sorted.sort();
    idx = int'($ceil(p * real'(sorted.size()))) - 1;
    if (idx < 0) idx = 0;
    return real'(sorted[idx]);
  endfunction

  // ADMIT_WINDOW as it stands; a block without the register answers PSLVERR, and the tracker's
  // size is then the only limit
  task read_admit_window(output int window, output bit present);
    bit [31:0] value;
    bit slverr;
    env.be.apb_access(0, 16'h0038, 0, value, slverr);
    present = !slverr;
    window  = slverr ? int'(TB_NUM_TAG) : int'(value[12:0]);
  endtask

  // Ring one command each time every earlier one of the SQ has completed
  task feed_drain(int f, int sqid, int kind, int blocks, int batch);
    host_sq sq = host.fns[f].sqs[sqid];
    host_cq cq = host.fns[f].cqs[sq.cqid];
    longint unsigned base = cq.cqes;
    int count = 0;
    sent[f] = 0;
    while (feeding) begin
      if (count == int'(cq.cqes - base)) begin
        for (int i = 0; i < batch; i++) host.submit(make_cmd(f, sqid, kind, blocks), 0);
        count += batch;
        sent[f] += batch;
        host.ring_sq(f, sqid);
      end
      cycles(1);
    end
  endtask

  // Drift of two functions' grants between any two points, from the specification's bound since
  // reset: 2 x Q_i x Q_j + 15 x (Q_i + Q_j). We see grants as SQE reads leaving TX, which may
  // leave out of grant order, so one grant of 8 of each function out of place is allowed on top.
  function automatic int pair_bound(int qi, int qj);
    return 2 * qi * qj + (15 + MAX_GRANT) * (qi + qj);
  endfunction

  // Pairwise share bound over every stretch of a stream of SQE reads, one entry per SQE; returns
  // the worst use of the bound
  function automatic real check_drift(int stream[$], int weight[int], bit skip[int], string what);
    int drift[TB_NUM_FUNC][TB_NUM_FUNC];
    int high[TB_NUM_FUNC][TB_NUM_FUNC];
    int low[TB_NUM_FUNC][TB_NUM_FUNC];
    int counts[int];
    real worst = 0.0;
    int worst_i = -1;
    int worst_j = -1;
    foreach (weight[f]) counts[f] = 0;
    for (int i = 0; i < TB_NUM_FUNC; i++)
      for (int j = 0; j < TB_NUM_FUNC; j++) begin
        drift[i][j] = 0;
        high[i][j] = 0;
        low[i][j] = 0;
      end

    // D(i, j) = S_i x Q_j - S_j x Q_i for i < j
    foreach (stream[k]) begin
      int f = stream[k];
      counts[f]++;
      for (int j = f + 1; j < TB_NUM_FUNC; j++) begin
        drift[f][j] += weight[j];
        if (drift[f][j] > high[f][j]) high[f][j] = drift[f][j];
      end
      for (int i = 0; i < f; i++) begin
        drift[i][f] -= weight[i];
        if (drift[i][f] < low[i][f]) low[i][f] = drift[i][f];
      end
    end

    foreach (weight[i]) begin
      if (skip.exists(i)) continue;
      foreach (weight[j]) begin
        real used;
        if (j <= i || skip.exists(j)) continue;
        used = real'(high[i][j] - low[i][j]) / real'(pair_bound(weight[i], weight[j]));
        if (used > worst) begin
          worst = used;
          worst_i = i;
          worst_j = j;
        end
      end
    end
    tb_info($sformatf(
            "%s: %0d SQEs, worst pair f%0d (weight %0d, %0d SQEs) and f%0d (weight %0d, %0d SQEs), drift %0d of its bound %0d",
            what,
            stream.size(),
            worst_i,
            weight[worst_i],
            counts[worst_i],
            worst_j,
            weight[worst_j],
            counts[worst_j],
            high[worst_i][worst_j] - low[worst_i][worst_j],
            pair_bound(weight[worst_i], weight[worst_j])
            ));
    tb_check(worst <= 1.0, $sformatf(
             "%s: f%0d and f%0d drift %0d apart, past the pairwise share bound %0d",
             what,
             worst_i,
             worst_j,
             high[worst_i][worst_j] - low[worst_i][worst_j],
             pair_bound(weight[worst_i], weight[worst_j])
             ));
    return worst;
  endfunction

  // Dispatches of each weight class, summed over its functions, against the class's weighted share
  // of the COMMANDs first to stop - 1
  function automatic void check_class_shares(int first, int stop, int weight[int], bit skip[int],
                                             string what);
    int class_count[int];
    int class_weight[int];
    int class_size[int];
    int total = 0;
    int weight_total = 0;
    real worst = 0.0;
    int worst_class = -1;

    foreach (weight[f]) begin
      if (skip.exists(f)) continue;
      if (!class_weight.exists(weight[f])) begin
        class_count[weight[f]] = 0;
        class_weight[weight[f]] = 0;
        class_size[weight[f]] = 0;
      end
      class_weight[weight[f]] += weight[f];
      class_size[weight[f]]++;
      weight_total += weight[f];
    end
    for (int i = first; i < stop; i++) begin
      int f = env.be.cmd_func_log[i];
      if (skip.exists(f) || !weight.exists(f)) continue;
      class_count[weight[f]]++;
      total++;
    end

    foreach (class_weight[w]) begin
      real share = real'(total) * real'(class_weight[w]) / real'(weight_total);
      real dev = (real'(class_count[w]) - share) / share;
      string sign = (dev < 0) ? "-" : "+";
      if (dev < 0) dev = -dev;
      tb_info($sformatf("%s: weight %0d class of %0d functions dispatched %0d, share %0.1f, %s%0.2f%%",
                        what, w, class_size[w], class_count[w], share, sign, 100.0 * dev));
      if (dev > worst) begin
        worst = dev;
        worst_class = w;
      end
    end
    tb_info($sformatf("%s: %0d COMMANDs, worst weight class %0d at %0.2f%% of its share, limit 5%%",
                      what, total, worst_class, 100.0 * worst));
    tb_check(total > 0, $sformatf("%s: no COMMAND in the measurement", what));
    tb_check(worst <= 0.05, $sformatf("%s: weight %0d class off its weighted share by %0.2f%%", what,
                                      worst_class, 100.0 * worst));
  endfunction

  // Weighted shares of 64 functions with weights 1 to 8, every SQ backlogged, at the reset value
  // of every other setting. Regime 0 is arbiter-bound (no data, immediate back end), 1 link-bound
  // (4 KiB reads, one SQ per function) and 2 back-end-bound (no data, a back end that takes one
  // COMMAND in 8 cycles). A guest, when given, rings a batch each time its in-flight count
  // reaches zero. It may take no more than its share, and the others split the rest by weight.
  // Every window of 16,384 COMMANDs sliding by 1,024 is checked within 5%. With +measure_cycles
  // the run is a short twin instead. It cannot resolve 5% per function, so it checks the pairwise
  // share bound of the arbiter over every stretch of the SQE reads of that many cycles, and each
  // weight class's summed COMMANDs within 5% of the class's weighted share.
  task t_fairness(int regime, int guest = -1, int guest_batch = 1);
    int nf = TB_NUM_FUNC;
    int window = 16384;
    int step = 1024;
    int slides = 4;
    int measure = 0;
    int warm;
    int admit;
    bit admit_present;
    int weight[int];
    int weight_sum = 0;
    int first;
    int stop;
    int fetch_first;
    int stream[$];
    bit not_backlogged[int];
    int empty_before[int];
    longint t_first;
    longint t_last;
    int counts[int];
    real worst = 0.0;
    int worst_fn = -1;
    int worst_win = -1;
    real rate;
    string regime_name;
    string name;
    int progress;
    int kind;

    void'($value$plusargs("fair_slides=%d", slides));
    void'($value$plusargs("measure_cycles=%d", measure));
    case (regime)
      0: regime_name = "arbiter-bound";
      1: regime_name = "link-bound";
      default: regime_name = "back-end-bound";
    endcase
    if (guest >= 0) regime_name = {regime_name, " with a draining guest"};
    name = {"fairness ", regime_name};

    read_admit_window(admit, admit_present);
    tb_info($sformatf("%s: ADMIT_WINDOW %0d%s", name, admit,
                      admit_present ? "" : " (no register, tracker size)"));
    knobs.be_latency = 0;
    knobs.lba_size = 512;
    host.fill_reads = 0;
    for (int f = 0; f < nf; f++) begin
      weight[f] = (f % 8) + 1;
      weight_sum += weight[f];
      set_weight(f, weight[f]);
    end
    if (regime == 1) setup_range(0, nf - 1, 1, 128, 128);
    else setup_range(0, nf - 1, 1, 1024, 1024);
    tb_info($sformatf("%s: %0d functions set up", name, nf));

    // Every SQ but the guest's written ahead
    kind = (regime == 1) ? 1 : 0;
    if (regime == 2) env.be.cmd_interval = 8;
    warm = (regime == 0) ? 2048 : ((admit < TB_NUM_TAG) ? admit : TB_NUM_TAG) + 1024;
    feeding = 1;
    for (int f = 0; f < nf; f++) begin
      automatic int fn = f;
      sent[fn] = 0;
      if (fn == guest) begin
        not_backlogged[fn] = 1;
        fork
          feed_drain(fn, 1, kind, 8, guest_batch);
        join_none
      end else begin
        fork
          feed_full(fn, 1, kind, 8, (regime == 1) ? 16 : 64);
        join_none
      end
    end

    // The window, or the tracker without one, fills before the measurement starts
    while (env.be.cmd_func_log.size() < warm) cycles(64);
    first = env.be.cmd_func_log.size();
    fetch_first = host.fetch_func_log.size();
    foreach (host.fns[f]) empty_before[f] = host.fns[f].sqs[1].empty_count;
    t_first = cyc;
    if (measure > 0) begin
      tb_info($sformatf("%s: measuring SQE reads over %0d cycles", name, measure));
      cycles(measure);
      stop = env.be.cmd_func_log.size();
    end else begin
      stop = first + window + slides * step;
      tb_info($sformatf("%s: measuring commands %0d to %0d, %0d windows of %0d", name, first,
                        stop - 1, slides + 1, window));
      progress = first + 2048;
      while (env.be.cmd_func_log.size() < stop) begin
        cycles(64);
        if (env.be.cmd_func_log.size() >= progress) begin
          tb_info($sformatf("%s: %0d commands dispatched", name, progress));
          progress += 2048;
        end
      end
      t_first = env.be.cmd_cycle_log[first];
    end
    t_last = env.be.cmd_cycle_log[stop-1];

    // Every function but the guest must have been backlogged the whole time
    foreach (host.fns[f]) begin
      host_sq sq = host.fns[f].sqs[1];
      if (not_backlogged.exists(f)) continue;
      tb_check(sq.empty_count == empty_before[f], $sformatf(
               "%s: f%0d SQ ran empty at cycle %0d inside the measurement (%0d to %0d)",
               name,
               f,
               sq.empty_cycle,
               t_first,
               t_last
               ));
    end
    rate = real'(stop - first) / real'(t_last - t_first);
    tb_info($sformatf("%s: %0d commands in %0d cycles, %0.3f per cycle", name, stop - first,
                      t_last - t_first, rate));
    // The back end must set the pace in its own regime
    if (regime == 2)
      tb_check(rate >= 0.95 / 8.0, $sformatf(
               "%s: the back end took %0.3f commands per cycle of its 0.125, so it did not set the pace",
               name,
               rate
               ));
    if (guest >= 0) tb_info($sformatf("%s: guest f%0d rang %0d commands", name, guest, sent[guest]));

    if (measure > 0) begin
      // Grants in SQE-read order, one entry per SQE
      for (int i = fetch_first; i < host.fetch_func_log.size(); i++)
        for (int k = 0; k < host.fetch_count_log[i]; k++) stream.push_back(host.fetch_func_log[i]);
      worst = check_drift(stream, weight, not_backlogged, name);
      check_class_shares(first, stop, weight, not_backlogged, name);
      feeding = 0;
      env.be.cmd_interval = 0;
      tb_info($sformatf("%s: worst pair at %0.0f%% of the pairwise share bound", name, 100.0 * worst
              ));
    end else begin
      for (int f = 0; f < nf; f++) counts[f] = 0;
      for (int i = first; i < first + window; i++) counts[env.be.cmd_func_log[i]]++;
      for (int s = 0; s <= slides; s++) begin
        real win_worst = 0.0;
        int win_fn = 0;
        int rest = window;
        int rest_weight = weight_sum;
        if (s > 0)
          for (int i = 0; i < step; i++) begin
            counts[env.be.cmd_func_log[first+(s-1)*step+i]]--;
            counts[env.be.cmd_func_log[first+window+(s-1)*step+i]]++;
          end

        // The guest may only fall short of its share; the others split what it left
        if (guest >= 0) begin
          real share = real'(window) * real'(weight[guest]) / real'(weight_sum);
          real over = (real'(counts[guest]) - share) / share;
          if (over > win_worst) begin
            win_worst = over;
            win_fn = guest;
          end
          rest -= counts[guest];
          rest_weight -= weight[guest];
          if (s == 0)
            tb_info($sformatf("%s: guest f%0d weight %0d dispatched %0d, share %0.1f", name, guest,
                              weight[guest], counts[guest], share));
        end
        for (int f = 0; f < nf; f++) begin
          real share;
          real dev;
          if (f == guest) continue;
          share = real'(rest) * real'(weight[f]) / real'(rest_weight);
          dev = (real'(counts[f]) - share) / share;
          if (dev < 0) dev = -dev;
          if (dev > win_worst) begin
            win_worst = dev;
            win_fn = f;
          end
          if (s == 0 && f < 8)
            tb_info($sformatf(
                    "%s: f%0d weight %0d dispatched %0d, share %0.1f",
                    name,
                    f,
                    weight[f],
                    counts[f],
                    share
                    ));
        end
        tb_info($sformatf(
                "%s: window %0d worst f%0d weight %0d, %0d commands, deviation %0.2f%%",
                name,
                s,
                win_fn,
                weight[win_fn],
                counts[win_fn],
                100.0 * win_worst
                ));
        if (win_worst > worst) begin
          worst = win_worst;
          worst_fn = win_fn;
          worst_win = s;
        end
      end
      feeding = 0;
      env.be.cmd_interval = 0;
      tb_info($sformatf(
              "%s: worst deviation %0.2f%% (f%0d, window %0d), target 5%%",
              name,
              100.0 * worst,
              worst_fn,
              worst_win
              ));
      tb_check(worst <= 0.05, $sformatf(
               "%s: f%0d off its weighted share by %0.2f%% in window %0d",
               name,
               worst_fn,
               100.0 * worst,
               worst_win
               ));
    end
    flr_all(0, nf - 1, 200000);
    tb_info($sformatf("%s: every function reset", name));
  endtask

  // 64 functions at queue depth 64 with a 1.0 us host round trip and a back end that answers at
  // once; the figure is taken over a steady window after skip completions
  task t_throughput(bit to_host, int blocks, int qd, int skip, int measured);
    int nf = TB_NUM_FUNC;
    longint unsigned c_start;
    int bytes = blocks * 512;
    longint unsigned c0;
    longint unsigned t0;
    longint unsigned p0;
    longint unsigned c1;
    longint unsigned t1;
    real per_cmd;
    real mcps;
    real link;
    real data_rate;
    string what = $sformatf("%s %0d KiB", to_host ? string'("read") : string'("write"),
                            bytes / 1024);

    knobs.host_rt = 400;
    knobs.host_rt_jitter = 0;
    knobs.be_latency = 0;
    knobs.lba_size = 512;
    host.fill_reads = (blocks <= 8);
    // The back end hands out 128 KiB in 4 KiB XFERs, so it builds buffer data as the DMA goes
    knobs.be_xfer_chunk = (blocks > 8) ? 4096 : 0;
    link = real'(knobs.link_rate_x8) / 8.0;
    setup_range(0, nf - 1, 1, 128, 128);
    tb_info($sformatf("throughput %s: %0d functions set up", what, nf));
    fork
      port_monitor();
    join_none
    c_start = host.completed;
    start_feeders(0, nf - 1, to_host ? 1 : 2, blocks, qd);
    tb_info($sformatf(
            "throughput %s: %0d functions at queue depth %0d, host round trip %0d cycles, link %0.3f B/cycle",
            what,
            nf,
            qd,
            knobs.host_rt,
            link
            ));

    while (host.completed < c_start + longint'(skip)) cycles(64);
    tb_info($sformatf("throughput %s: %0d commands completed, measuring", what, skip));
    c0 = host.completed;
    t0 = cyc;
    p0 = to_host ? env.pcie.tx_payload_bytes : env.pcie.cpl_bytes_sent;
    monitoring = 1;
    while (host.completed < c0 + longint'(measured)) cycles(16);
    c1 = host.completed;
    t1 = cyc;
    monitoring = 0;
    feeding = 0;

    per_cmd = real'(t1 - t0) / real'(c1 - c0);
    mcps = 400.0 / per_cmd;
    data_rate = real'(c1 - c0) * real'(bytes) / real'(t1 - t0);
    tb_info($sformatf(
            "throughput %s: %0d commands in %0d cycles, %0.1f cycles each, %0.2f M/s at 400 MHz",
            what,
            c1 - c0,
            t1 - t0,
            per_cmd,
            mcps
            ));
    tb_info($sformatf(
            "throughput %s: data %0.2f B/cycle, %0.1f%% of the link payload rate %0.2f B/cycle (link carried %0.2f)",
            what,
            data_rate,
            100.0 * data_rate / link,
            link,
            real'((to_host ? env.pcie.tx_payload_bytes : env.pcie.cpl_bytes_sent) - p0) / real'(t1 - t0)
            ));
    tb_info($sformatf(
            "throughput %s: TX beats %0.1f per command, TX valid %0.1f%% (stalled %0.1f%%), idle %0.1f%%, host reads in flight %0.1f, back-end commands in flight %0.1f",
            what,
            real'(tx_beats) / real'(c1 - c0),
            100.0 * real'(tx_beats) / real'(t1 - t0),
            100.0 * real'(tx_stalls) / real'(t1 - t0),
            100.0 * real'(tx_idle) / real'(t1 - t0),
            real'(host_reads_sum) / real'(samples),
            real'(be_inflight_sum) / real'(samples)
            ));
    if (to_host)
      tb_check(mcps >= 3.0, $sformatf(
               "throughput %s: %0.2f M commands/s, target 3.0", what, mcps));
    flr_all(0, nf - 1, 400000);
    tb_info($sformatf("throughput %s: every function reset", what));
  endtask

  // 64 functions with 128 KiB commands. The back end hands out each command's data in 4 KiB XFERs
  // and the DMA engine serves them by turns, so the first command completes only after most of
  // the data of all of them has moved. We therefore take the data rate over a window of cycles
  // once every command that the tracker and the admission window let in is in the back end,
  // instead of counting completions.
  task t_throughput_large(bit to_host, int blocks, int qd);
    int nf = TB_NUM_FUNC;
    int fill = (nf * qd < TB_NUM_TAG) ? nf * qd : TB_NUM_TAG;
    int settle = 8192;
    int window = 65536;
    int admit;
    bit admit_present;
    int base;
    int filled;
    longint unsigned start;
    longint unsigned c0;
    longint unsigned t0;
    longint unsigned d0;
    longint unsigned p0;
    real data_rate;
    real link;
    string what = $sformatf("%s %0d KiB", to_host ? string'("read") : string'("write"),
                            blocks / 2);

    knobs.host_rt = 400;
    knobs.host_rt_jitter = 0;
    knobs.be_latency = 0;
    knobs.lba_size = 512;
    host.fill_reads = 0;
    knobs.be_xfer_chunk = 4096;
    link = real'(knobs.link_rate_x8) / 8.0;
    void'($value$plusargs("measure_cycles=%d", window));
    // The admission window, when smaller, is what fills
    read_admit_window(admit, admit_present);
    if (admit < fill) fill = admit;
    setup_range(0, nf - 1, 1, 128, 128);
    tb_info($sformatf("throughput %s: %0d functions set up", what, nf));
    fork
      port_monitor();
    join_none

    // Fill: every command in the back end
    base  = env.be.cmd_func_log.size();
    start = cyc;
    start_feeders(0, nf - 1, to_host ? 1 : 2, blocks, qd);
    tb_info($sformatf(
            "throughput %s: %0d functions at queue depth %0d, host round trip %0d cycles, link %0.3f B/cycle",
            what,
            nf,
            qd,
            knobs.host_rt,
            link
            ));
    // A fill that stops short is reported after the figure
    while (env.be.cmd_func_log.size() - base < fill && cyc - start < 200000) cycles(64);
    filled = env.be.cmd_func_log.size() - base;
    tb_info($sformatf("throughput %s: %0d of %0d commands in the back end after %0d cycles", what,
                      filled, fill, cyc - start));
    cycles(settle);

    // Read data is the TX payload less CQEs and MSI-X messages, write data the AXI write beats
    c0 = host.completed;
    t0 = cyc;
    d0 = to_host ? env.pcie.tx_payload_bytes - host_message_bytes() : 64 * env.be.axi_write_beats;
    p0 = to_host ? env.pcie.tx_payload_bytes : env.pcie.cpl_bytes_sent;
    monitoring = 1;
    cycles(window);
    monitoring = 0;
    feeding = 0;
    data_rate = real'((to_host ? env.pcie.tx_payload_bytes - host_message_bytes() :
        64 * env.be.axi_write_beats) - d0) / real'(cyc - t0);

    tb_info($sformatf(
            "throughput %s: data %0.2f B/cycle over %0d cycles, %0.1f%% of the link payload rate %0.2f B/cycle (link carried %0.2f), %0d commands completed",
            what,
            data_rate,
            cyc - t0,
            100.0 * data_rate / link,
            link,
            real'((to_host ? env.pcie.tx_payload_bytes : env.pcie.cpl_bytes_sent) - p0) /
                real'(cyc - t0),
            host.completed - c0
            ));
    tb_info($sformatf(
            "throughput %s: TX valid %0.1f%% (stalled %0.1f%%), idle %0.1f%%, host reads in flight %0.1f, back-end commands in flight %0.1f",
            what,
            100.0 * real'(tx_beats) / real'(window),
            100.0 * real'(tx_stalls) / real'(window),
            100.0 * real'(tx_idle) / real'(window),
            real'(host_reads_sum) / real'(samples),
            real'(be_inflight_sum) / real'(samples)
            ));
    tb_check(filled >= fill, $sformatf(
             "throughput %s: only %0d of %0d commands reached the back end in 200000 cycles",
             what,
             filled,
             fill
             ));
    if (to_host)
      tb_check(data_rate >= 0.9 * link, $sformatf(
               "throughput %s: %0.1f%% of the link payload rate, target 90%%",
               what,
               100.0 * data_rate / link
               ));
    flr_all(0, nf - 1, 400000);
    tb_info($sformatf("throughput %s: every function reset", what));
  endtask

  // Doorbell to COMMAND at queue depth 1, less the host model's SQE read time
  task t_latency_idle();
    longint worst = 0;
    longint sum = 0;
    int n = 16;
    setup_fn(0, 1);
    // Warm the path, then measure one command at a time
    for (int i = 0; i < 4 + n; i++) begin
      host_cmd c = host.flush_cmd(0, 1);
      longint  raw;
      longint  sqe_read;
      longint  net;
      cycles(200);
      host.submit(c);
      host.wait_done(c, 20000);
      if (i < 4) continue;
      tb_check(
          c.db_cycle >= 0 && c.dispatch_cycle >= 0 && c.fetch_mrd_cycle >= 0 && c.fetch_cpl_cycle >= 0,
          "latency probe points missing");
      raw = c.dispatch_cycle - c.db_cycle;
      sqe_read = c.fetch_cpl_cycle - c.fetch_mrd_cycle;
      net = raw - sqe_read;
      tb_info($sformatf("latency: raw %0d cycles, SQE read %0d, controller %0d", raw, sqe_read, net
              ));
      sum += net;
      if (net > worst) worst = net;
    end
    tb_info($sformatf(
            "latency_idle: controller cycles worst %0d mean %0d over %0d commands (target 80)",
            worst,
            sum / n,
            n
            ));
    tb_check(worst <= 80, $sformatf(
             "doorbell to COMMAND %0d cycles after the SQE read, target 80", worst));
  endtask

  // Admin guests of latency_loaded_admin and the admin commands each keeps outstanding
  localparam int ADMIN_GUESTS = 16;
  localparam int ADMIN_GUEST_DEPTH = 1;
  longint unsigned admin_sent;

  // Keep depth Set Features commands of f outstanding, with one admin doorbell per entry
  task feed_admin(int f, int depth);
    host_cq acq = host.fns[f].cqs[0];
    longint unsigned base = acq.cqes;
    int count = 0;
    while (feeding && !halted.exists(f)) begin
      if (count - int'(acq.cqes - base) < depth) begin
        host_cmd c = host.new_cmd(f, 0, 8'h09);
        c.sqe = host.make_sqe(8'h09, c.cid, 0, 0, 0, 32'h0000_0007, 32'h000f_000f, 0);
        c.check_dw0 = 0;
        host.submit(c);
        count++;
        admin_sent++;
      end else begin
        cycles(1);
      end
    end
  endtask

  // One function at queue depth 1 beside 63 functions whose SQs are kept full of 4 KiB reads, so
  // the admission window stays full. In the link-bound regime the link sets the load's pace. In
  // the back-end-bound ones a back end serves one command in 160 cycles: regime 2 takes one
  // COMMAND in 160 cycles at its port, and regime 3 takes every COMMAND at once and holds it
  // until its turn. Regime 4 is link-bound, and 16 of the loaded functions also flood their admin
  // SQs, each ringing for one admin entry as soon as its previous one has completed.
  task t_latency_loaded(int regime);
    int nf = TB_NUM_FUNC;
    int n = 1000;
    int measure = 0;
    int interval = (regime == 2 || regime == 3) ? 160 : 0;
    string what = (regime == 4) ? "latency_loaded_admin" :
        (regime == 3) ? "latency_loaded_backend_hold" :
        (regime == 2) ? "latency_loaded_backend" : "latency_loaded";
    longint unsigned admin_base;
    longint net[$];
    longint raw[$];
    longint to_read[$];
    longint from_read[$];
    real p99;
    real raw_p99;
    longint worst = 0;
    longint unsigned t0;
    longint unsigned d0;
    longint unsigned c0;
    real load_rate;
    real cmd_rate;
    int base;
    int admit;
    bit admit_present;
    int empty_before[int];
    real inflight_mean;
    longint limit;
    longint unsigned measured_cycles;
    bit open_at_limit = 0;
    longint sqe_read_sum = 0;
    longint after_sum = 0;
    real own_rate;
    real share_rate;
    real target_rate;
    knobs.host_rt = 400;
    knobs.host_rt_jitter = 0;
    knobs.be_latency = 0;
    knobs.lba_size = 512;
    host.fill_reads = 0;
    void'($value$plusargs("measure_cycles=%d", measure));
    read_admit_window(admit, admit_present);
    setup_range(0, nf - 1, 1, 128, 128);
    tb_info($sformatf("%s: %0d functions set up, ADMIT_WINDOW %0d%s", what, nf, admit,
                      admit_present ? "" : " (no register, tracker size)"));
    if (regime == 3) env.be.hold_interval = interval;
    else env.be.cmd_interval = interval;
    base = env.be.cmd_func_log.size();
    start_feeders(1, nf - 1, 1, 8, 16, 1);
    while (env.be.cmd_func_log.size() - base < ((admit < TB_NUM_TAG) ? admit : TB_NUM_TAG) + 1024)
      cycles(64);
    tb_info($sformatf("%s: load running, %0d commands dispatched", what,
                      env.be.cmd_func_log.size() - base));
    admin_sent = 0;
    if (regime == 4)
      for (int f = 1; f <= ADMIN_GUESTS; f++) begin
        automatic int fn = f;
        fork
          feed_admin(fn, ADMIN_GUEST_DEPTH);
        join_none
      end
    while (regime == 4 && admin_sent < 4 * ADMIN_GUESTS * ADMIN_GUEST_DEPTH) cycles(16);
    admin_base = admin_sent;

    inflight_sum = 0;
    inflight_samples = 0;
    fork
      inflight_monitor(1, nf - 1);
    join_none
    foreach (host.fns[f]) empty_before[f] = host.fns[f].sqs[1].empty_count;
    t0 = cyc;
    d0 = env.pcie.tx_payload_bytes - host_message_bytes();
    c0 = env.be.commands;
    inflight_on = 1;

    // The measure ends on its own cycle limit, a short twin's after that many cycles with at least
    // 100 commands for a p99. A command not dispatched 400 cycles after its doorbell at the limit
    // counts as a miss.
    limit = (measure > 0) ? longint'(measure) : longint'(n) * FULL_CYCLES_PER_CMD;
    for (int i = 0; i < n; i++) begin
      host_cmd c;
      if (cyc - t0 >= limit) break;
      c = host.flush_cmd(0, 1);
      if (i > 0 && i % 100 == 0) tb_info($sformatf("%s: %0d commands measured", what, i));
      host.submit(c);
      while (!c.done && !c.discarded && cyc - t0 < limit) cycles(1);
      // A twin's last command is usually still in flight at the limit. It is a miss only if it
      // has waited past the target without being dispatched.
      if (!c.done) begin
        open_at_limit = (c.dispatch_cycle < 0) && (c.db_cycle >= 0) && (cyc - c.db_cycle > 400);
        break;
      end
      tb_check(
          c.db_cycle >= 0 && c.dispatch_cycle >= 0 && c.fetch_mrd_cycle >= 0 && c.fetch_cpl_cycle >= 0,
          "latency probe points missing");
      raw.push_back(c.dispatch_cycle - c.db_cycle);
      net.push_back(c.dispatch_cycle - c.db_cycle - (c.fetch_cpl_cycle - c.fetch_mrd_cycle));
      to_read.push_back(c.fetch_mrd_cycle - c.db_cycle);
      from_read.push_back(c.dispatch_cycle - c.fetch_cpl_cycle);
      sqe_read_sum += c.fetch_cpl_cycle - c.fetch_mrd_cycle;
      after_sum += c.done_cycle - c.dispatch_cycle;
      if (net[$] > worst) worst = net[$];
    end
    measured_cycles = cyc - t0;
    load_rate = real'(env.pcie.tx_payload_bytes - host_message_bytes() - d0) / real'(measured_cycles);
    cmd_rate = real'(env.be.commands - c0) / real'(measured_cycles);
    inflight_on = 0;
    feeding = 0;
    inflight_mean = real'(inflight_sum) / real'(inflight_samples);
    for (int f = 1; f < nf; f++)
      tb_check(host.fns[f].sqs[1].empty_count == empty_before[f], $sformatf(
               "%s: f%0d SQ of the load ran empty at cycle %0d", what, f,
               host.fns[f].sqs[1].empty_cycle));
    if (net.size() == 0) tb_fail($sformatf("%s: no command completed in %0d cycles", what, measured_cycles));

    // What the queue-depth-1 function got, its weighted share of the COMMANDs (every function has
    // weight 1 here), and what it would ask for if every command met the target
    own_rate = real'(net.size()) / real'(measured_cycles);
    share_rate = cmd_rate / real'(nf);
    target_rate = 1.0 / (400.0 + real'(sqe_read_sum + after_sum) / real'(net.size()));
    tb_info($sformatf(
            "%s: f0 took one command per %0.0f cycles, its share is one per %0.0f, and at the target it would ask for one per %0.0f",
            what,
            1.0 / own_rate,
            1.0 / share_rate,
            1.0 / target_rate
            ));
    p99 = percentile(net, 0.99);
    raw_p99 = percentile(raw, 0.99);
    // Where the controller cycles go: doorbell to SQE read, and SQE read data to COMMAND
    tb_info($sformatf(
            "%s: doorbell to SQE read p50 %0.0f p99 %0.0f, SQE data to COMMAND p50 %0.0f p99 %0.0f",
            what,
            percentile(to_read, 0.5),
            percentile(to_read, 0.99),
            percentile(from_read, 0.5),
            percentile(from_read, 0.99)
            ));
    tb_info($sformatf(
            "%s: controller cycles p99 %0.0f, worst %0d, p50 %0.0f over %0d commands (target 400 at p99); raw p99 %0.0f, p50 %0.0f",
            what,
            p99,
            worst,
            percentile(net, 0.5),
            net.size(),
            raw_p99,
            percentile(raw, 0.5)
            ));
    tb_info($sformatf(
            "%s: load %0.2f B/cycle of read data (%0.1f%% of the link payload rate), %0.4f COMMANDs per cycle, %0.1f I/O commands between SQE read and CQE against a window of %0d",
            what,
            load_rate,
            100.0 * load_rate * 8.0 / real'(knobs.link_rate_x8),
            cmd_rate,
            inflight_mean,
            admit
            ));
    if (regime == 4) begin
      tb_info($sformatf("%s: %0d guests rang %0d admin commands in the measure, one per %0.1f cycles",
                        what, ADMIN_GUESTS, admin_sent - admin_base,
                        real'(measured_cycles) / real'(admin_sent - admin_base)));
      tb_check(admin_sent - admin_base >= longint'(measured_cycles) / 100,
               $sformatf("%s: only %0d admin commands in %0d cycles, so the guests did not flood",
                         what, admin_sent - admin_base, measured_cycles));
    end
    if (regime == 2 || regime == 3)
      tb_check(cmd_rate >= 0.95 / real'(interval), $sformatf(
               "%s: the back end took %0.4f COMMANDs per cycle of its %0.4f, so it did not set the pace",
               what,
               cmd_rate,
               1.0 / real'(interval)
               ));
    else
      tb_check(load_rate * 8.0 >= 0.9 * real'(knobs.link_rate_x8), $sformatf(
               "%s: the load moved only %0.2f B/cycle, so the other functions were not saturated",
               what,
               load_rate
               ));
    // Commands between SQE read and CQE are granted and not yet freed, so a full window shows as
    // nearly W of them. The places of grants not yet read and CQEs not yet freed are a few. A
    // block without the window must fill the tracker's entries that the load can reach instead.
    if (!admit_present) admit = (nf - 1) * (TAG_RSV_PER_FUNC + 32);
    tb_check(inflight_mean >= 0.9 * real'(admit), $sformatf(
             "%s: %0.1f I/O commands in flight on average, so the window of %0d was not full",
             what,
             inflight_mean,
             admit
             ));
    tb_check(p99 <= 400.0, $sformatf("%s: p99 %0.0f controller cycles, target 400", what, p99));
    tb_check(!open_at_limit && (net.size() >= ((measure > 0) ? 100 : n)), $sformatf(
             "%s: %0d commands measured in %0d cycles%s, too few for a p99", what, net.size(),
             measured_cycles, open_at_limit ? " and one still open at the limit" : ""));
    env.be.cmd_interval = 0;
    env.be.release_waiting();
    flr_all(0, nf - 1, 400000);
    tb_info($sformatf("%s: every function reset", what));
  endtask

  // Completions per loaded function over a span of cycles
  task count_window(int span, output longint unsigned counts[int]);
    longint unsigned prior[int];
    foreach (loaded[f]) prior[f] = host.fns[f].cqs[1].cqes;
    cycles(span);
    foreach (loaded[f]) counts[f] = host.fns[f].cqs[1].cqes - prior[f];
  endtask

  // FLR of a VF with 64 commands held in the back end while other functions run 4 KiB reads at
  // queue depth 64. Each of them must keep its completions over the FLR window within 5% of an
  // equal window just before. With every other VF loaded a function gets one command in 62, so
  // the windows must be long enough to hold some 50 commands per function.
  task t_flr_containment(int last_load, int full_span);
    int vf = 9;
    int span = full_span;
    longint unsigned vf_base;
    real total_dev;
    longint unsigned base[int];
    longint unsigned during[int];
    longint unsigned base_total = 0;
    longint unsigned during_total = 0;
    longint ack = -1;
    real worst = 0.0;
    int worst_fn = -1;
    knobs.host_rt = 400;
    knobs.host_rt_jitter = 0;
    knobs.be_latency = 0;
    knobs.lba_size = 512;
    host.fill_reads = 0;
    env.fw_setup();
    setup_range(1, (last_load > vf) ? last_load : vf, 1, 128, 128);
    env.be.latency_of[vf] = 50_000_000;
    void'($value$plusargs("flr_window=%d", span));
    vf_base = env.be.commands;
    for (int i = 0; i < 64; i++) host.submit(make_cmd(vf, 1, 1, 8), 0);
    host.ring_sq(vf, 1);
    // The VF's commands are all in the back end before the load starts
    begin
      longint unsigned start = cyc;
      while (env.be.commands - vf_base < 64) begin
        cycles(16);
        if (cyc - start > 50000)
          tb_fail($sformatf("f%0d: %0d of 64 commands dispatched", vf, env.be.commands - vf_base));
      end
    end
    for (int f = 1; f <= last_load; f++) if (f != vf) loaded[f] = 1;
    start_feeders(1, (last_load < vf) ? last_load : vf - 1, 1, 8, 64);
    if (last_load > vf) start_feeders(vf + 1, last_load, 1, 8, 64);
    while (host.completed < 1024) cycles(64);
    tb_info($sformatf("flr_containment: %0d functions loaded, %0d commands completed",
                      loaded.size(), host.completed));
    begin
      int held = 0;
      foreach (env.be.tags[t]) if (env.be.tags[t].busy && env.be.tags[t].func == vf) held++;
      tb_check(held == 64, $sformatf("f%0d has %0d commands in the back end, expected 64", vf, held));
    end

    count_window(span, base);
    halted[vf] = 1;
    env.pcie.flr_pulse(vf);
    count_window(span, during);
    tb_check(env.pcie.flr_done_count.exists(vf), $sformatf(
             "f%0d FLR not done within the %0d-cycle window", vf, span));
    foreach (env.be.aborts[i])
    if (env.be.aborts[i].func == vf && !env.be.aborts[i].sq) ack = env.be.aborts[i].ack_cycle;
    tb_check(ack >= 0, "no function-scope ABORT and ABORT_ACK for the FLR");
    feeding = 0;

    foreach (loaded[f]) begin
      real dev;
      tb_check(base[f] > 0, $sformatf("f%0d completed nothing before the FLR", f));
      dev = (real'(during[f]) - real'(base[f])) / real'(base[f]);
      if (loaded.size() <= 8)
        tb_info($sformatf(
                "flr_containment: f%0d completed %0d before and %0d during the FLR window, %0.2f%%",
                f,
                base[f],
                during[f],
                100.0 * dev
                ));
      if (dev < 0) dev = -dev;
      if (dev > worst) begin
        worst = dev;
        worst_fn = f;
      end
      base_total += base[f];
      during_total += during[f];
    end
    tb_info($sformatf(
            "flr_containment: %0d functions completed %0d commands before and %0d during the %0d-cycle FLR window",
            loaded.size(),
            base_total,
            during_total,
            span
            ));
    tb_info($sformatf(
            "flr_containment: FLR done %0d cycles after ABORT_ACK (target 20000), worst throughput change %0.2f%% (f%0d, %0d and %0d commands), target 5%%",
            env.pcie.last_flr_done_cycle(vf) - ack,
            100.0 * worst,
            worst_fn,
            base[worst_fn],
            during[worst_fn]
            ));
    total_dev = (real'(during_total) - real'(base_total)) / real'(base_total);
    if (total_dev < 0) total_dev = -total_dev;
    tb_info($sformatf("flr_containment: the loaded functions together moved %0.2f%%, target 5%%",
                      100.0 * total_dev));
    tb_check(env.pcie.last_flr_done_cycle(vf) - ack <= 20000, $sformatf(
             "FLR took %0d cycles after ABORT_ACK", env.pcie.last_flr_done_cycle(vf) - ack));
    tb_check(total_dev <= 0.05, $sformatf(
             "the loaded functions' throughput moved %0.2f%% together during the FLR",
             100.0 * total_dev));
    // A function's 5% is resolved only by the full window
    if (span >= full_span)
      tb_check(worst <= 0.05, $sformatf(
               "f%0d throughput moved %0.2f%% during the FLR", worst_fn, 100.0 * worst));
    expect_event(vf, EV_RESET_DONE, 32'h2, 2000);
    host.forget_fn(vf);
    flr_all(1, vf - 1, 400000);
    if (last_load > vf) flr_all(vf + 1, last_load, 400000);
    tb_info("flr_containment: every function reset");
  endtask

  // FLR of a VF while four other functions reset and one deletes 16 SQs, each with commands held
  // in the back end; the FLR must still finish within 20,000 cycles of its ABORT_ACK
  task t_flr_crowd();
    int vf = 9;
    int del_fn = 8;
    host_cmd deletes[$];
    longint ack = -1;
    bit [31:0] csts;
    knobs.be_latency = 20;
    env.fw_setup();
    setup_range(4, vf, 1, 128, 128);
    for (int q = 2; q <= 16; q++) host.create_cq(del_fn, q, 16, 0, 0);
    for (int q = 2; q <= 16; q++) host.create_sq(del_fn, q, 16, q);
    for (int f = 4; f <= vf; f++) env.be.latency_of[f] = 50_000_000;

    // Commands held in the back end everywhere
    for (int i = 0; i < 64; i++) host.submit(make_cmd(vf, 1, 1, 8), 0);
    host.ring_sq(vf, 1);
    for (int f = 4; f <= 7; f++) begin
      for (int i = 0; i < 16; i++) host.submit(make_cmd(f, 1, 0, 0), 0);
      host.ring_sq(f, 1);
    end
    for (int q = 1; q <= 16; q++) begin
      for (int i = 0; i < 4; i++) host.submit(make_cmd(del_fn, q, 0, 0), 0);
      host.ring_sq(del_fn, q);
    end
    begin
      longint unsigned start = cyc;
      while (env.be.commands < 64 + 64 + 64) begin
        cycles(16);
        if (cyc - start > 100000) tb_fail("held commands were not all dispatched");
      end
    end

    // Everything at once
    for (int f = 4; f <= 7; f++) halted[f] = 1;
    halted[vf] = 1;
    @(negedge vif.clk);
    vif.fn_flr_req[vf] = 1'b1;
    vif.fn_flr_req[4] = 1'b1;
    vif.fn_flr_req[5] = 1'b1;
    vif.fn_vf_en[6] = 1'b0;
    @(negedge vif.clk);
    vif.fn_flr_req[vf] = 1'b0;
    vif.fn_flr_req[4] = 1'b0;
    vif.fn_flr_req[5] = 1'b0;
    host.reg_write32(7, 32'h14, 32'h0046_0000);
    // All 16 deletions are queued at once, and the block runs them one after another
    for (int q = 1; q <= 16; q++) begin
      host_cmd c = host.new_cmd(del_fn, 0, OPC_DELETE_SQ);
      c.sqe = host.make_sqe(OPC_DELETE_SQ, c.cid, 0, 0, 0, 32'(q), 0, 0);
      c.check_dw0 = 0;
      host.submit(c, 0);
      deletes.push_back(c);
    end
    host.ring_sq(del_fn, 0);

    begin
      longint unsigned start = cyc;
      foreach (halted[f])
      if (f != 7)
        while (!env.pcie.flr_done_count.exists(f)) begin
          cycles(16);
          if (cyc - start > 400000) tb_fail($sformatf("f%0d reset not done in 400000 cycles", f));
        end
      foreach (deletes[i])
      while (!deletes[i].done) begin
        cycles(16);
        if (cyc - start > 400000) tb_fail($sformatf("SQ deletion %0d still open", i + 1));
      end
    end
    foreach (deletes[i])
    tb_check(deletes[i].status == ST_SUCCESS, $sformatf(
             "Delete SQ %0d status 0x%0h", i + 1, deletes[i].status));
    foreach (host.outstanding[k])
    tb_check(host.outstanding[k].func != del_fn || host.outstanding[k].sqid == 0, $sformatf(
             "f%0d sq%0d cid %0d open after its SQ was deleted",
             del_fn,
             host.outstanding[k].sqid,
             host.outstanding[k].cid
             ));
    for (int q = 1; q <= 16; q++) host.drop_sq(del_fn, q);
    foreach (env.be.aborts[i])
    if (env.be.aborts[i].func == vf && !env.be.aborts[i].sq) ack = env.be.aborts[i].ack_cycle;
    tb_check(ack >= 0, "no function-scope ABORT and ABORT_ACK for the FLR");
    tb_info($sformatf(
            "flr_crowd: FLR of f%0d done %0d cycles after its ABORT_ACK (target 20000)",
            vf,
            env.pcie.last_flr_done_cycle(vf) - ack
            ));
    tb_check(env.pcie.last_flr_done_cycle(vf) - ack <= 20000, $sformatf(
             "FLR beside four resets and 16 SQ deletions took %0d cycles after ABORT_ACK",
             env.pcie.last_flr_done_cycle(vf) - ack
             ));

    // CC.EN reset of f7 ends when CSTS reads zero
    begin
      longint unsigned start = cyc;
      forever begin
        host.reg_read32(7, 32'h1c, csts);
        if (!csts[0]) break;
        if (cyc - start > 100000) tb_fail("f7 CSTS.RDY still set 100000 cycles after CC.EN cleared");
        cycles(64);
      end
    end
    foreach (halted[f]) host.forget_fn(f);
    @(negedge vif.clk);
    vif.fn_vf_en[6] = 1'b1;
    for (int q = 1; q <= 16; q++) host.delete_cq(del_fn, q);
  endtask
endclass
