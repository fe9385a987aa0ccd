// Fair share beside functions whose back end sends one XFER at a time: writes, weights, a mix

class tb_tests_vshare2 extends tb_tests_vpark;
  localparam int SERIAL_FUNCS = 4;
  // 4 KiB commands of 512-byte blocks
  localparam int SERIAL_BLOCKS = 8;
  // The SQs are deeper than the per-function cap, so the arbiter and not the host decides the
  // shares and no SQ runs empty while it is measured
  localparam int SERIAL_SQ_ENTRIES = 1024;
  localparam int SERIAL_BATCH = 64;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "share_serial_write":
      t_share_serial(name, '{1, 1, 1, 1}, '{0, 0, 0, 1}, '{0, 0, 0, 0});
      "share_serial_weights":
      t_share_serial(name, '{1, 2, 4, 2}, '{0, 0, 0, 1}, '{1, 1, 1, 1});
      "share_serial_mixed":
      t_share_serial(name, '{1, 1, 1, 1}, '{1, 1, 0, 0}, '{1, 0, 1, 0});
      default: found = 0;
    endcase
  endtask

  // Functions 0 to 3 keep their SQs full of 4 KiB reads (to_host) or writes at the given weights,
  // and the back end of each serial function sends its next XFER only after the XFER_DONE of the
  // one before, so each of its XFERs finds nothing else of its function in the DMA engine. Shares
  // are counted in COMMANDs at the back-end port over one window of SHARE_WINDOW commands
  // (+share_window=N shortens it), and bytes are printed beside them.
  //
  // A serial function must not go over its share. It may fall short, because its own back end and,
  // for writes, the host read round trip limit it, and what it leaves may then go to any backlogged
  // function. So every backlogged function is held to at least its share, and to at most its share
  // only while every serial function has reached its own.
  task t_share_serial(string name, int weight[SERIAL_FUNCS], bit serial[SERIAL_FUNCS],
                      bit to_host[SERIAL_FUNCS]);
    int window = SHARE_WINDOW;
    int admit;
    bit admit_present;
    int weight_sum = 0;
    int warm;
    int first;
    int stop;
    int counts[SERIAL_FUNCS];
    int empty_before[SERIAL_FUNCS];
    longint unsigned bytes_first[SERIAL_FUNCS];
    longint unsigned bytes_moved[SERIAL_FUNCS];
    longint unsigned bytes_total = 0;
    bit serial_reached = 1;
    real share[SERIAL_FUNCS];
    real deviation[SERIAL_FUNCS];
    longint t_first;
    longint t_last;

    void'($value$plusargs("share_window=%d", window));
    read_admit_window(admit, admit_present);
    knobs.be_latency = 0;
    knobs.lba_size = 512;

    // Weights, queues and serial back ends
    for (int f = 0; f < SERIAL_FUNCS; f++) begin
      set_weight(f, weight[f]);
      weight_sum += weight[f];
    end
    setup_range(0, SERIAL_FUNCS - 1, 1, SERIAL_SQ_ENTRIES, SERIAL_SQ_ENTRIES);
    for (int f = 0; f < SERIAL_FUNCS; f++) begin
      if (serial[f]) env.be.serial_xfer[f] = 1;
      tb_info($sformatf("%s: f%0d weight %0d, 4 KiB %s%s", name, f, weight[f],
                        to_host[f] ? string'("reads") : string'("writes"),
                        serial[f] ? string'(", one XFER at a time") : string'("")));
    end
    tb_info($sformatf("%s: window %0d commands, ADMIT_WINDOW %0d%s", name, window, admit,
                      admit_present ? string'("") : string'(" (no register)")));

    // Backlog on every SQ
    feeding = 1;
    for (int f = 0; f < SERIAL_FUNCS; f++) begin
      automatic int fn = f;
      automatic int kind = to_host[f] ? 1 : 2;
      sent[fn] = 0;
      fork
        feed_full(fn, 1, kind, SERIAL_BLOCKS, SERIAL_BATCH);
      join_none
    end

    // Measure once the admission window has filled
    warm = ((admit < TB_NUM_TAG) ? admit : TB_NUM_TAG) + 1024;
    while (env.be.cmd_func_log.size() < warm) cycles(64);
    first = env.be.cmd_func_log.size();
    stop = first + window;
    for (int f = 0; f < SERIAL_FUNCS; f++) begin
      bytes_first[f] = env.be.xfer_bytes_by_func.exists(f) ? env.be.xfer_bytes_by_func[f] : 0;
      empty_before[f] = host.fns[f].sqs[1].empty_count;
    end
    while (env.be.cmd_func_log.size() < stop) cycles(64);
    for (int f = 0; f < SERIAL_FUNCS; f++) begin
      bytes_moved[f] = (env.be.xfer_bytes_by_func.exists(f) ? env.be.xfer_bytes_by_func[f] : 0) -
          bytes_first[f];
      bytes_total += bytes_moved[f];
    end
    t_first = env.be.cmd_cycle_log[first];
    t_last = env.be.cmd_cycle_log[stop-1];
    tb_info($sformatf("%s: commands %0d to %0d in cycles %0d to %0d, %0.1f cycles each", name,
                      first, stop - 1, t_first, t_last,
                      real'(t_last - t_first) / real'(window - 1)));

    // Every SQ stayed backlogged
    for (int f = 0; f < SERIAL_FUNCS; f++) begin
      host_sq sq = host.fns[f].sqs[1];
      tb_check(sq.empty_count == empty_before[f], $sformatf(
               "%s: f%0d SQ ran empty at cycle %0d inside the measurement", name, f,
               sq.empty_cycle));
    end

    // Commands against the weighted shares
    for (int f = 0; f < SERIAL_FUNCS; f++) counts[f] = 0;
    for (int i = first; i < stop; i++) counts[env.be.cmd_func_log[i]]++;
    for (int f = 0; f < SERIAL_FUNCS; f++) begin
      share[f] = real'(window) * real'(weight[f]) / real'(weight_sum);
      deviation[f] = (real'(counts[f]) - share[f]) / share[f];
      if (serial[f] && deviation[f] < -SHARE_TOLERANCE) serial_reached = 0;
      tb_info($sformatf(
              "%s: f%0d%s dispatched %0d commands, share %0.1f (%0.2f%%), moved %0d bytes, %0.2f%% of the %0d bytes moved",
              name, f, serial[f] ? string'(" (one XFER at a time)") : string'(""), counts[f],
              share[f], 100.0 * deviation[f], bytes_moved[f],
              100.0 * real'(bytes_moved[f]) / real'(bytes_total), bytes_total));
    end

    // Serial functions first, since going over is what the express path would give them
    for (int f = 0; f < SERIAL_FUNCS; f++)
    if (serial[f])
      tb_check(deviation[f] <= SHARE_TOLERANCE, $sformatf(
               "%s: f%0d, whose back end sends one XFER at a time, dispatched %0d of %0d commands against a share of %0.1f (%0.2f%% over, target 5%%)",
               name, f, counts[f], window, share[f], 100.0 * deviation[f]));
    for (int f = 0; f < SERIAL_FUNCS; f++)
    if (!serial[f])
      tb_check(deviation[f] >= -SHARE_TOLERANCE, $sformatf(
               "%s: backlogged f%0d of weight %0d dispatched %0d of %0d commands against a share of %0.1f (%0.2f%% short, target 5%%)",
               name, f, weight[f], counts[f], window, share[f], -100.0 * deviation[f]));
    if (serial_reached) begin
      for (int f = 0; f < SERIAL_FUNCS; f++)
      if (!serial[f])
        tb_check(deviation[f] <= SHARE_TOLERANCE, $sformatf(
                 "%s: backlogged f%0d of weight %0d dispatched %0d of %0d commands against a share of %0.1f (%0.2f%% over, target 5%%) with every serial function at its share",
                 name, f, weight[f], counts[f], window, share[f], 100.0 * deviation[f]));
    end else begin
      tb_info($sformatf(
              "%s: a serial function fell short of its share, so the backlogged ones are held only to at least theirs",
              name));
    end

    feeding = 0;
    env.be.serial_xfer.delete();
    flr_all(0, SERIAL_FUNCS - 1, 200000);
    tb_info($sformatf("%s: every function reset", name));
  endtask
endclass
