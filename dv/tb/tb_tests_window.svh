// Admission window probes: overrun, places returned at a reset, per-function cap

class tb_tests_window extends tb_tests_perf;
  localparam int OVERRUN = 7;
  localparam int LARGEST_GRANT = 8;
  localparam int WINDOW_RESET = 512;
  // A returned place is taken at the next picks and its SQE is read over one host round trip
  // (400 cycles and jitter). The bound allows about three of those, and the ABORT_ACK is held
  // far longer, so tags freed by the sweep cannot stand in for the returned places.
  localparam int RETURN_BOUND = 1500;
  localparam int ACK_HOLD = 12000;
  localparam int FLR_BOUND = 20000;
  localparam int QUIET = 2000;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "window_overrun": t_window_overrun();
      "window_flr_return": t_window_flr_return();
      "window_cap": t_window_cap();
      default: found = 0;
    endcase
  endtask

  task set_window(int window);
    bit [31:0] value;
    env.be.apb_write(16'h0038, 32'(window));
    env.be.apb_read(16'h0038, value);
    tb_check(value[12:0] == 13'(window), $sformatf(
             "ADMIT_WINDOW reads %0d after a write of %0d", value[12:0], window));
  endtask

  // I/O commands of a function that the back end holds and that are not aborted
  function int held_of(int f);
    int n = 0;
    foreach (env.be.tags[t])
    if (env.be.tags[t].busy && !env.be.tags[t].aborted && env.be.tags[t].sqid != 0 &&
        env.be.tags[t].func == f)
      n++;
    return n;
  endfunction

  function int held_sum(int first, int last);
    int n = 0;
    for (int f = first; f <= last; f++) n += held_of(f);
    return n;
  endfunction

  // The back end keeps every COMPLETE of these functions until the test lets one go
  function void hold_range(int first, int last);
    for (int f = first; f <= last; f++) env.be.hold_completes[f] = 1;
  endfunction

  function void release_one(int f);
    int rest[$] = env.be.held_completes[f];
    int one[$];
    one.push_back(rest.pop_front());
    env.be.held_completes[f] = one;
    env.be.release_completes(f);
    env.be.held_completes[f] = rest;
  endfunction

  function void release_range(int first, int last);
    for (int f = first; f <= last; f++) begin
      env.be.hold_completes.delete(f);
      env.be.release_completes(f);
    end
  endfunction

  // Wait until the held count of first to last has not changed for quiet cycles
  task settle(int first, int last, int quiet, int limit, string what, output int held);
    longint unsigned start = cyc;
    longint unsigned still = cyc;
    held = held_sum(first, last);
    while (cyc - still < quiet) begin
      int now;
      cycles(100);
      now = held_sum(first, last);
      if (now != held) begin
        still = cyc;
        held  = now;
      end
      if (cyc - start > limit)
        tb_fail($sformatf("%s: the held count still changes after %0d cycles", what, limit));
    end
  endtask

  task wait_held(int first, int last, int count, int limit, string what);
    longint unsigned start = cyc;
    while (held_sum(first, last) < count) begin
      cycles(16);
      if (cyc - start > limit)
        tb_fail($sformatf("%s: the back end holds %0d of %0d commands after %0d cycles", what,
                          held_sum(first, last), count, limit));
    end
  endtask

  task submit_flushes(int f, int sqid, int count, bit ring = 1);
    for (int i = 0; i < count; i++) host.submit(host.flush_cmd(f, sqid), 0);
    if (ring) host.ring_sq(f, sqid);
  endtask

  // Every SQ must still have entries that were not fetched, so the window and not the host
  // stopped the grants
  function void check_backlog(int f, int sqid, string what);
    host_sq sq = host.fns[f].sqs[sqid];
    tb_check(sq.fetch_ptr != sq.doorbelled, $sformatf(
             "%s: f%0d SQ %0d ran out of entries", what, f, sqid));
  endfunction

  task finish(int first, int last, string what);
    set_window(WINDOW_RESET);
    release_range(first, last);
    env.drain(400000, what);
  endtask

  // Eight functions of weights 1 to 8 and QSCALE 8, so a pick may take 8 SQEs, behind a window of
  // 40 that no completion frees. Each function first puts one command in flight, which keeps
  // express grants out of the count. The count must stop between W and W + 7, and stay there
  // while places are freed one at a time and then in bursts.
  task t_window_overrun();
    int first = 0;
    int last = 7;
    int window = 40;
    int held;
    int worst = 0;
    int bursts[3] = '{4, 12, 24};
    knobs.be_latency = 0;
    env.be.apb_write(16'h0004, 32'd8);
    set_window(window);
    setup_range(first, last, 1, 256, 256);
    for (int f = first; f <= last; f++) set_weight(f, f - first + 1);
    hold_range(first, last);

    // One command in flight per function
    for (int f = first; f <= last; f++) submit_flushes(f, 1, 1);
    wait_held(first, last, last - first + 1, 20000, "window_overrun first commands");

    // Every SQ backlogged at once
    for (int f = first; f <= last; f++) submit_flushes(f, 1, 200, 0);
    for (int f = first; f <= last; f++) host.ring_sq(f, 1);
    settle(first, last, QUIET, 100000, "window_overrun fill", held);
    tb_info($sformatf("window_overrun: %0d I/O commands held behind a window of %0d", held, window));
    tb_check(held >= window && held <= window + OVERRUN, $sformatf(
             "window_overrun: the count stopped at %0d, the window of %0d allows %0d to %0d", held,
             window, window, window + OVERRUN));
    worst = held - window;

    // Free one place at a time, from functions that keep a command in flight
    for (int i = 0; i < 16; i++) begin
      int f;
      longint unsigned done = host.completed;
      longint unsigned start = cyc;
      do f = int'(rng.range(first, last));
      while (!env.be.held_completes.exists(f) || env.be.held_completes[f].size() < 2);
      release_one(f);
      while (host.completed == done) begin
        cycles(16);
        if (cyc - start > 20000) tb_fail($sformatf("window_overrun: f%0d COMPLETE not posted", f));
      end
      settle(first, last, QUIET, 100000, "window_overrun refill", held);
      if (held - window > worst) worst = held - window;
      tb_check(held >= window && held <= window + OVERRUN, $sformatf(
               "window_overrun: after place %0d was freed the count is %0d, the window of %0d allows %0d to %0d",
               i, held, window, window, window + OVERRUN));
    end

    // Several places freed in a burst, so the refill takes more than one pick
    foreach (bursts[k]) begin
      int spare = 0;
      int freed = 0;
      longint unsigned done = host.completed;
      longint unsigned start = cyc;
      for (int f = first; f <= last; f++)
      if (env.be.held_completes.exists(f) && env.be.held_completes[f].size() > 1)
        spare += env.be.held_completes[f].size() - 1;
      tb_check(spare >= bursts[k], $sformatf(
               "window_overrun: %0d commands to free, a burst of %0d wanted", spare, bursts[k]));
      while (freed < bursts[k]) begin
        int f = int'(rng.range(first, last));
        if (!env.be.held_completes.exists(f) || env.be.held_completes[f].size() < 2) continue;
        release_one(f);
        freed++;
      end
      while (host.completed < done + bursts[k]) begin
        cycles(16);
        if (cyc - start > 20000)
          tb_fail($sformatf("window_overrun: a burst of %0d COMPLETEs not posted", bursts[k]));
      end
      settle(first, last, QUIET, 100000, "window_overrun burst refill", held);
      if (held - window > worst) worst = held - window;
      tb_check(held >= window && held <= window + OVERRUN, $sformatf(
               "window_overrun: after a burst of %0d frees the count is %0d, the window of %0d allows %0d to %0d",
               bursts[k], held, window, window, window + OVERRUN));
    end
    for (int f = first; f <= last; f++) check_backlog(f, 1, "window_overrun");
    tb_info($sformatf("window_overrun: largest overrun %0d (bound %0d)", worst, OVERRUN));
    finish(first, last, "window_overrun");
  endtask

  // Function 1 fills a window of 40 with commands that the back end keeps, and functions 2 to 8
  // become backlogged behind it. An FLR of function 1 must hand its places to the others at
  // once, while its ABORT_ACK is held, and the sweep that later frees its tags must not hand them
  // out a second time.
  task t_window_flr_return();
    int victim = 1;
    int first = 2;
    int last = 8;
    int window = 40;
    int others = last - first + 1;
    int held;
    int abort_idx;
    longint unsigned pulse;
    longint unsigned resumed;
    longint ack;
    int done_before;
    knobs.be_latency = 0;
    env.be.apb_write(16'h0004, 32'd4);
    set_window(window);
    setup_range(victim, last, 1, 256, 256);
    hold_range(victim, last);

    // The victim alone fills the window
    submit_flushes(victim, 1, 200);
    settle(victim, victim, QUIET, 100000, "window_flr_return victim", held);
    tb_info($sformatf("window_flr_return: f%0d holds %0d places of %0d", victim, held, window));
    tb_check(held >= window && held <= window + OVERRUN + 1, $sformatf(
             "window_flr_return: f%0d alone holds %0d commands behind a window of %0d", victim,
             held, window));

    // The others find the window full and get at most their one express command each
    for (int f = first; f <= last; f++) submit_flushes(f, 1, 200);
    settle(first, last, QUIET, 100000, "window_flr_return others", held);
    tb_info($sformatf("window_flr_return: functions %0d to %0d hold %0d commands beside it", first,
                      last, held));
    tb_check(held <= others, $sformatf(
             "window_flr_return: %0d functions took %0d commands while the window was full",
             others, held));

    // FLR with every back-end response held, so no tag of the victim can be freed
    abort_idx = env.be.aborts.size();
    done_before = env.pcie.flr_done_count.exists(victim) ? env.pcie.flr_done_count[victim] : 0;
    knobs.be_rsp_gap_pct = 100;
    env.pcie.flr_pulse(victim);
    pulse = cyc;
    while (held_sum(first, last) < window) begin
      cycles(4);
      if (cyc - pulse > RETURN_BOUND)
        tb_fail($sformatf(
                "window_flr_return: %0d cycles after the FLR the others hold %0d commands, the window is %0d",
                RETURN_BOUND, held_sum(first, last), window));
    end
    resumed = cyc;
    tb_info($sformatf("window_flr_return: the others filled the window %0d cycles after the FLR",
                      resumed - pulse));
    settle(first, last, QUIET, 100000, "window_flr_return refill", held);
    tb_check(held <= window + OVERRUN, $sformatf(
             "window_flr_return: the others hold %0d commands after the FLR, above %0d", held,
             window + OVERRUN));
    tb_check(env.be.aborts.size() > abort_idx && env.be.aborts[abort_idx].func == victim &&
             env.be.aborts[abort_idx].ack_cycle < 0,
             "window_flr_return: the victim's ABORT was not sent or was acknowledged early");
    while (cyc - pulse < ACK_HOLD) cycles(16);

    // The ABORT_ACK goes out, the FLR ends and the victim's entries are freed by the sweep
    knobs.be_rsp_gap_pct = 0;
    while (env.be.aborts[abort_idx].ack_cycle < 0) begin
      cycles(4);
      if (cyc - pulse > 2 * ACK_HOLD) tb_fail("window_flr_return: the ABORT_ACK was not taken");
    end
    ack = env.be.aborts[abort_idx].ack_cycle;
    while (!env.pcie.flr_done_count.exists(victim) ||
           env.pcie.flr_done_count[victim] == done_before) begin
      cycles(16);
      if (cyc - ack > FLR_BOUND)
        tb_fail($sformatf("window_flr_return: f%0d FLR not done %0d cycles after its ABORT_ACK",
                          victim, FLR_BOUND));
    end
    tb_info($sformatf("window_flr_return: f%0d FLR done %0d cycles after its ABORT_ACK", victim,
                      env.pcie.last_flr_done_cycle(victim) - ack));
    env.be.hold_completes.delete(victim);
    env.be.held_completes.delete(victim);
    host.forget_fn(victim);
    settle(first, last, QUIET, 100000, "window_flr_return after the FLR", held);
    tb_info($sformatf("window_flr_return: the others hold %0d commands after the FLR ended",
                      held));
    tb_check(held >= window && held <= window + OVERRUN, $sformatf(
             "window_flr_return: after the victim's tags were freed the others hold %0d commands, the window of %0d allows %0d to %0d",
             held, window, window, window + OVERRUN));
    for (int f = first; f <= last; f++) check_backlog(f, 1, "window_flr_return");
    finish(first, last, "window_flr_return");
  endtask

  // Function 0 has 16 backlogged SQs, and functions 1 to 7 one command each in flight, all held
  // by the back end, behind a window of 48 with weights 1 and QSCALE 1. The sum of the active
  // weights is then 8, so function 0 is granted only while it holds at most 48 / 8 + 1 = 7, and
  // the last grant may add up to 8. Once the others finish it is alone and fills the window.
  task t_window_cap();
    int big = 0;
    int first = 1;
    int last = 7;
    int window = 48;
    int nsq = 16;
    int active = last - first + 2;
    int limit = (window + active) / active;
    int held;
    knobs.be_latency = 0;
    set_window(window);
    setup_fn(big, nsq, 64, 64);
    setup_range(first, last, 1, 64, 64);
    hold_range(big, last);

    for (int f = first; f <= last; f++) submit_flushes(f, 1, 1);
    wait_held(first, last, last - first + 1, 20000, "window_cap other functions");
    for (int q = 1; q <= nsq; q++) submit_flushes(big, q, 32, 0);
    for (int q = 1; q <= nsq; q++) host.ring_sq(big, q);
    settle(big, big, QUIET, 100000, "window_cap capped", held);
    tb_info($sformatf(
            "window_cap: f%0d with %0d SQs holds %0d beside %0d active functions (granted while at most %0d, bound %0d)",
            big, nsq, held, active - 1, limit, limit + LARGEST_GRANT));
    tb_check(held > limit && held <= limit + LARGEST_GRANT, $sformatf(
             "window_cap: f%0d holds %0d commands, the cap allows %0d to %0d", big, held, limit + 1,
             limit + LARGEST_GRANT));
    for (int q = 1; q <= nsq; q++) check_backlog(big, q, "window_cap");

    // The others complete, so function 0 is the only active one and the window limits it
    release_range(first, last);
    settle(big, big, QUIET, 100000, "window_cap alone", held);
    tb_info($sformatf("window_cap: f%0d alone holds %0d behind a window of %0d", big, held,
                      window));
    tb_check(held >= window && held <= window + OVERRUN, $sformatf(
             "window_cap: f%0d alone holds %0d commands, the window of %0d allows %0d to %0d", big,
             held, window, window, window + OVERRUN));
    finish(big, last, "window_cap");
  endtask
endclass
