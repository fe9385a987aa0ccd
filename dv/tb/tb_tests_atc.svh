// Translation cache isolation at the top level

class tb_tests_atc extends tb_tests_perf;
  // Function 0's translations wait 2,000 cycles (5 us) in the ATS agent
  localparam int FLOOD_HOLD = 2000;
  localparam int FLOOD_DEPTH = 64;
  localparam int MEASURED = 200;
  // Allowed growth of function 1's p99 over its run without function 0. The SQE read may wait
  // for one more TLP on TX, and function 1's 4 KiB of read data may share TX turn by turn with one
  // transfer of function 0 (64 data beats and 16 headers).
  localparam int DISPATCH_MARGIN = 16;
  localparam int COMPLETION_MARGIN = 80;
  // CQE latency bound of the specification with the CQ page cached and TX unstalled
  localparam int CQE_BOUND = 64;

  // Start of the four data pages that function 1 reuses
  longint unsigned reuse_base;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "ats_miss_flood": t_ats_miss_flood();
      default: found = 0;
    endcase
  endtask

  // A 4 KiB read of function 1 on one of its four reused pages. The host allocator leaves a gap
  // of 0 to 3 pages, so rewinding it keeps every read inside the same four pages.
  function host_cmd reused_read();
    host.fns[1].next_page = reuse_base;
    return host.io_cmd(1, 1, 1, rng.range(0, 1 << 20), 8);
  endfunction

  // One phase of queue-depth-1 reads on function 1
  task qd1_phase(string what, output longint dispatch[$], output longint completion[$],
                 output longint cqe_wait[$], output int overlapped);
    overlapped = 0;
    for (int i = 0; i < MEASURED; i++) begin
      host_cmd c = reused_read();
      cycles(int'(rng.range(50, 150)));
      if (env.ats.held_q.size() > 0) overlapped++;
      host.submit(c);
      host.wait_done(c, 100000);
      tb_check(c.db_cycle >= 0 && c.dispatch_cycle >= 0 && c.fetch_mrd_cycle >= 0 &&
                   c.fetch_cpl_cycle >= 0 && c.complete_cycle >= 0 && c.cqe_sop_cycle >= 0,
               $sformatf("%s: latency probe points missing for cid %0d", what, c.cid));
      dispatch.push_back(c.dispatch_cycle - c.db_cycle - (c.fetch_cpl_cycle - c.fetch_mrd_cycle));
      completion.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
      cqe_wait.push_back(c.cqe_sop_cycle - c.complete_cycle);
    end
  endtask

  function void report_phase(string what, longint dispatch[$], longint completion[$],
                             longint cqe_wait[$]);
    tb_info($sformatf(
            "ats_miss_flood %s: doorbell to COMMAND p50 %0.0f p99 %0.0f, COMMAND to CQE p50 %0.0f p99 %0.0f, COMPLETE to CQE worst %0.0f, over %0d commands",
            what,
            percentile(dispatch, 0.5),
            percentile(dispatch, 0.99),
            percentile(completion, 0.5),
            percentile(completion, 0.99),
            percentile(cqe_wait, 1.0),
            dispatch.size()
            ));
  endfunction

  // Function 1 runs queue-depth-1 reads on cached pages, first alone and then while function 0
  // keeps 64 reads to fresh pages in flight, each of which misses and waits on a slow ATS agent
  task t_ats_miss_flood();
    longint quiet_dispatch[$];
    longint quiet_completion[$];
    longint quiet_cqe[$];
    longint flood_dispatch[$];
    longint flood_completion[$];
    longint flood_cqe[$];
    int quiet_overlap;
    int flood_overlap;
    longint unsigned warm_requests;
    longint unsigned flood_requests;
    longint unsigned flood_start;
    real quiet_p99;
    real flood_p99;

    knobs.link_limit = 0;
    knobs.host_rt_jitter = 0;
    env.mmu.offset[0] = 64'h0000_0300_0000_0000;
    env.mmu.offset[1] = 64'h0000_0500_0000_0000;
    @(negedge vif.clk);
    vif.fn_ats_en[0] = 1'b1;
    vif.fn_ats_en[1] = 1'b1;
    setup_fn(0, 1, 128, 128);
    setup_fn(1, 1);
    reuse_base = host.fns[1].next_page + 64'h10_0000;

    // Warm function 1's SQ, CQ and data pages
    for (int i = 0; i < 64; i++) begin
      host_cmd c = reused_read();
      host.submit(c);
      host.wait_done(c, 100000);
    end
    warm_requests = env.ats.requests_by_func[1];
    tb_info($sformatf("ats_miss_flood: f1 warm after %0d translation requests", warm_requests));

    // Function 1 alone
    qd1_phase("alone", quiet_dispatch, quiet_completion, quiet_cqe, quiet_overlap);
    report_phase("alone", quiet_dispatch, quiet_completion, quiet_cqe);

    // Function 1 beside function 0's misses
    env.ats.hold_of[0] = FLOOD_HOLD;
    flood_requests = env.ats.requests_by_func.exists(0) ? env.ats.requests_by_func[0] : 0;
    start_feeders(0, 0, 1, 8, FLOOD_DEPTH);
    flood_start = cyc;
    while (!env.ats.requests_by_func.exists(0) ||
           env.ats.requests_by_func[0] - flood_requests < 8 || env.ats.held_q.size() == 0) begin
      cycles(16);
      if (cyc - flood_start > 8 * FLOOD_HOLD)
        tb_fail("ats_miss_flood: f0 made fewer than 8 translation requests");
    end
    qd1_phase("beside f0", flood_dispatch, flood_completion, flood_cqe, flood_overlap);
    flood_requests = env.ats.requests_by_func[0] - flood_requests;
    report_phase("beside f0", flood_dispatch, flood_completion, flood_cqe);
    tb_info($sformatf(
            "ats_miss_flood: f0 made %0d translation requests over %0d cycles and had some waiting at %0d of %0d f1 doorbells",
            flood_requests,
            cyc - flood_start,
            flood_overlap,
            MEASURED
            ));
    feeding = 0;
    env.drain(400000, "ats_miss_flood");
    env.ats.hold_of.delete(0);

    // The load was there and function 1 never left its cache
    tb_check(flood_overlap >= MEASURED * 9 / 10, $sformatf(
             "ats_miss_flood: f0 had translations waiting at only %0d of %0d f1 doorbells",
             flood_overlap, MEASURED));
    tb_check(env.ats.requests_by_func[1] == warm_requests, $sformatf(
             "ats_miss_flood: f1 made %0d translation requests after warm-up",
             env.ats.requests_by_func[1] - warm_requests));

    // Latency against the run without function 0
    quiet_p99 = percentile(quiet_dispatch, 0.99);
    flood_p99 = percentile(flood_dispatch, 0.99);
    tb_check(flood_p99 <= quiet_p99 + DISPATCH_MARGIN, $sformatf(
             "ats_miss_flood: f1 doorbell to COMMAND p99 %0.0f beside f0, %0.0f alone, margin %0d",
             flood_p99, quiet_p99, DISPATCH_MARGIN));
    quiet_p99 = percentile(quiet_completion, 0.99);
    flood_p99 = percentile(flood_completion, 0.99);
    tb_check(flood_p99 <= quiet_p99 + COMPLETION_MARGIN, $sformatf(
             "ats_miss_flood: f1 COMMAND to CQE p99 %0.0f beside f0, %0.0f alone, margin %0d",
             flood_p99, quiet_p99, COMPLETION_MARGIN));
    tb_check(percentile(flood_cqe, 1.0) <= CQE_BOUND, $sformatf(
             "ats_miss_flood: f1 CQE started %0.0f cycles after its COMPLETE beside f0, bound %0d",
             percentile(flood_cqe, 1.0), CQE_BOUND));
  endtask
endclass
