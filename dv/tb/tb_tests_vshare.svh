// Fair share beside a back end that works on one function's commands one at a time

class tb_tests_vshare extends tb_tests_vpark;
  // share_serial_backend and share_serial_admitted: functions 0 to 3 of weight 1 read 4 KiB each,
  // and function 3's back end takes one command at a time
  localparam int SERIAL_LAST = 3;
  localparam int SERIAL_FN = 3;
  localparam int SERIAL_ENTRIES = 128;
  localparam int SERIAL_QUEUED = 64;
  // share_serial_admitted keeps 64 commands outstanding, which the admission window grants at
  // once, and a function counts as backlogged while 48 of them are open
  localparam int SERIAL_OUTSTANDING = 64;
  localparam int SERIAL_BACKLOG = 48;
  localparam int ADMIT_WINDOW_RESET = 512;
  localparam int SERIAL_BLOCKS = 8;
  localparam int SERIAL_WARM = 300;
  localparam int SERIAL_WINDOW = 16384;
  localparam real SERIAL_TOLERANCE = 0.05;

  longint unsigned cqe_base[int];

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "share_serial_backend": t_share_serial_backend(name, 0);
      "share_serial_admitted": t_share_serial_backend(name, 1);
      default: found = 0;
    endcase
  endtask

  // Top the SQ up to depth entries whenever the host sees fewer queued
  task keep_queued(int f, int depth);
    host_sq sq = host.fns[f].sqs[1];
    while (feeding && !halted.exists(f)) begin
      int queued = (sq.tail - sq.head + sq.entries) % sq.entries;
      if (queued < depth) begin
        for (int i = queued; i < depth; i++) host.submit(make_cmd(f, 1, 1, SERIAL_BLOCKS), 0);
        sent[f] += depth - queued;
        host.ring_sq(f, 1);
      end
      #16;
    end
  endtask

  // Keep depth commands outstanding, one new command and doorbell for every CQE
  task keep_outstanding(int f, int depth);
    host_sq sq = host.fns[f].sqs[1];
    host_cq cq = host.fns[f].cqs[sq.cqid];
    cqe_base[f] = cq.cqes;
    while (feeding && !halted.exists(f)) begin
      for (int open = sent[f] - int'(cq.cqes - cqe_base[f]); open < depth; open++) begin
        host.submit(make_cmd(f, 1, 1, SERIAL_BLOCKS), 1);
        sent[f]++;
      end
      cycles(1);
    end
  endtask

  // Commands of a keep_outstanding function whose doorbell the block has taken and whose CQE
  // has not landed
  function int open_commands(int f);
    host_sq sq = host.fns[f].sqs[1];
    host_cq cq = host.fns[f].cqs[sq.cqid];
    int unrung = (sq.tail - sq.doorbelled + sq.entries) % sq.entries;
    return sent[f] - unrung - int'(cq.cqes - cqe_base[f]);
  endfunction

  // Four backlogged functions of equal weight. Function 3's back end sends the XFER of its oldest
  // waiting command only once the block has taken the COMPLETE of the one before, and the other
  // three get each XFER at once and COMPLETE right after XFER_DONE. The requirement counts shares
  // in COMMANDs at the back-end port, so we hold every function, the slow one too, to within 5%
  // of a quarter of the window.
  //
  // With admitted clear the host keeps 64 commands queued in each SQ, so commands wait for their
  // grants. With it set the host keeps 64 outstanding and the admission window grants each one a
  // few cycles after its doorbell, so the backlog sits behind the arbiter instead of in the SQ.
  task t_share_serial_backend(string name, bit admitted);
    int nf = SERIAL_LAST + 1;
    int window = SERIAL_WINDOW;
    int admit;
    bit admit_present;
    int first = SERIAL_WARM;
    int stop;
    int counts[int];
    int empty_before[int];
    longint unsigned bytes_first[int];
    longint unsigned bytes_moved[int];
    longint unsigned bytes_total = 0;
    longint t_first;
    longint t_last;
    real share;
    real worst = 0.0;
    int worst_fn = 0;
    longint serial_idle = 0;
    int fewest[int];
    longint fewest_cycle[int];

    void'($value$plusargs("share_window=%d", window));
    tb_check(window > 0, $sformatf("%s: +share_window=%0d", name, window));
    stop = first + window;

    // Link at the Gen5 x4 rate, reads answered after 400 cycles, back end at once
    knobs.link_limit = 1;
    knobs.link_rate_x8 = 315;
    knobs.host_rt = 400;
    knobs.host_rt_jitter = 0;
    knobs.be_latency = 0;
    knobs.lba_size = 512;
    @(negedge vif.clk);
    for (int f = 0; f < nf; f++) begin
      vif.fn_mps[f] = 3'd1;
      vif.fn_mrrs[f] = 3'd2;
      vif.fn_ats_en[f] = 1'b0;
    end

    // Weights stay at their reset value
    for (int f = 0; f < nf; f++) begin
      bit [31:0] arb;
      env.be.apb_read(16'h1000 + 16'h40 * f + 16'h04, arb);
      tb_check(arb[3:0] == 4'd1, $sformatf(
               "%s: f%0d ARB 0x%08h after reset, WEIGHT should be 1", name, f, arb));
    end
    read_admit_window(admit, admit_present);
    if (admitted)
      tb_check(admit_present && admit == ADMIT_WINDOW_RESET, $sformatf(
               "%s: ADMIT_WINDOW %0d after reset, expected %0d", name, admit,
               ADMIT_WINDOW_RESET));
    setup_range(0, SERIAL_LAST, 1, SERIAL_ENTRIES, SERIAL_ENTRIES);
    env.be.serial_command[SERIAL_FN] = 1;
    if (admitted)
      tb_info($sformatf("%s: the host keeps %0d commands outstanding per function", name,
                        SERIAL_OUTSTANDING));
    tb_info($sformatf(
            "%s: %0d functions of weight 1, ADMIT_WINDOW %0d%s, f%0d one command at a time, window of %0d commands after %0d",
            name, nf, admit, admit_present ? string'("") : string'(" (no register)"), SERIAL_FN,
            window, first));

    feeding = 1;
    for (int f = 0; f < nf; f++) begin
      automatic int fn = f;
      sent[fn] = 0;
      fork
        if (admitted) keep_outstanding(fn, SERIAL_OUTSTANDING);
        else keep_queued(fn, SERIAL_QUEUED);
      join_none
    end

    // Window
    while (env.be.cmd_func_log.size() < first) cycles(1);
    for (int f = 0; f < nf; f++) begin
      bytes_first[f] = env.be.xfer_bytes_by_func.exists(f) ? env.be.xfer_bytes_by_func[f] : 0;
      empty_before[f] = host.fns[f].sqs[1].empty_count;
      fewest[f] = admitted ? open_commands(f) : 0;
      fewest_cycle[f] = cyc;
    end
    while (env.be.cmd_func_log.size() < stop) begin
      cycles(1);
      if (!env.be.serial_command_tag.exists(SERIAL_FN) || env.be.serial_command_tag[SERIAL_FN] < 0)
        serial_idle++;
      if (admitted)
        for (int f = 0; f < nf; f++) begin
          int open = open_commands(f);
          if (open < fewest[f]) begin
            fewest[f] = open;
            fewest_cycle[f] = cyc;
          end
        end
    end
    for (int f = 0; f < nf; f++) begin
      longint unsigned now = env.be.xfer_bytes_by_func.exists(f) ? env.be.xfer_bytes_by_func[f] : 0;
      bytes_moved[f] = now - bytes_first[f];
      bytes_total += bytes_moved[f];
    end
    t_first = env.be.cmd_cycle_log[first];
    t_last = env.be.cmd_cycle_log[stop-1];
    for (int f = 0; f < nf; f++) counts[f] = 0;
    for (int i = first; i < stop; i++) counts[env.be.cmd_func_log[i]]++;

    // Report
    share = real'(window) / real'(nf);
    tb_info($sformatf(
            "%s: commands %0d to %0d in cycles %0d to %0d, %0d bytes of XFER, %0.2f bytes per cycle",
            name, first, stop - 1, t_first, t_last, bytes_total,
            real'(bytes_total) / real'(t_last - t_first + 1)));
    for (int f = 0; f < nf; f++) begin
      real dev = (real'(counts[f]) - share) / share;
      tb_info($sformatf(
              "%s: f%0d%s dispatched %0d commands, share %0.1f, %0.2f%% off, one every %0.1f cycles, %0d bytes (%0.2f%% of the bytes)",
              name, f, (f == SERIAL_FN) ? string'(" (one command at a time)") : string'(""),
              counts[f], share, 100.0 * dev,
              (counts[f] > 0) ? real'(t_last - t_first + 1) / real'(counts[f]) : 0.0,
              bytes_moved[f], 100.0 * real'(bytes_moved[f]) / real'(bytes_total)));
      if (dev < 0) dev = -dev;
      if (dev > worst) begin
        worst = dev;
        worst_fn = f;
      end
    end
    tb_info($sformatf(
            "%s: f%0d's back end had no command of its own to work on in %0d of %0d cycles",
            name, SERIAL_FN, serial_idle, t_last - t_first + 1));
    tb_info($sformatf("%s: worst deviation f%0d, %0.2f%% off a share of %0.1f (target 5%%)", name,
                      worst_fn, 100.0 * worst, share));
    if (admitted)
      for (int f = 0; f < nf; f++)
        tb_info($sformatf(
                "%s: f%0d had at least %0d commands open in the block, fewest at cycle %0d", name,
                f, fewest[f], fewest_cycle[f]));

    // Every function backlogged, then the shares
    for (int f = 0; f < nf; f++) begin
      host_sq sq = host.fns[f].sqs[1];
      if (admitted)
        tb_check(fewest[f] >= SERIAL_BACKLOG, $sformatf(
                 "%s: f%0d had only %0d commands open at cycle %0d inside the window (backlogged needs %0d)",
                 name, f, fewest[f], fewest_cycle[f], SERIAL_BACKLOG));
      else
        tb_check(sq.empty_count == empty_before[f], $sformatf(
                 "%s: f%0d SQ ran empty at cycle %0d inside the window", name, f,
                 sq.empty_cycle));
    end
    tb_check(worst <= SERIAL_TOLERANCE, $sformatf(
             "%s: f%0d dispatched %0d of %0d commands against a share of %0.1f (%0.2f%% off, target 5%%)",
             name, worst_fn, counts[worst_fn], window, share, 100.0 * worst));

    feeding = 0;
    flr_all(0, SERIAL_LAST, 200000);
    env.be.serial_command.delete();
    tb_info($sformatf("%s: every function reset", name));
  endtask
endclass
