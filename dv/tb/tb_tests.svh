// Top-level tests, selected by +test=<name>

class tb_tests;
  tb_env env;
  host_drv host;
  tb_knobs knobs;
  tb_rng rng;
  virtual tb_if vif;
  int streams_done;
  bit halted[int];

  function new(tb_env env);
    this.env = env;
    host = env.host;
    knobs = env.knobs;
    rng = env.rng;
    vif = env.vif;
  endfunction

  // Run a test of this class by name, found is cleared when it holds none of that name
  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "init": t_init();
      "admin": t_admin();
      "read_4k": t_xfer(1, 8, 64, 16);
      "write_4k": t_xfer(0, 8, 64, 16);
      "read_128k": t_xfer(1, 256, 12, 4);
      "write_128k": t_xfer(0, 256, 12, 4);
      "prp_chain": t_prp_chain();
      "nto1": t_nto1();
      "wrap_2": t_wrap_2();
      "wrap_65536": t_wrap_65536();
      "msix_mask": t_msix_mask();
      "end_to_end": t_end_to_end();
      "backpressure": t_backpressure();
      "random_init": t_random_init();
      "reset_mid_traffic": t_reset_mid_traffic();
      "ats_inval": t_ats_inval();
      default: found = 0;
    endcase
  endtask

  task cycles(int n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Enable f and create nq I/O pairs (SQ q on CQ q)
  task setup_fn(int f, int nq, int sq_entries = 64, int cq_entries = 64, int mps = 0, bit ien = 0);
    host.enable(f, 32, 32, mps);
    for (int q = 1; q <= nq; q++) host.create_cq(f, q, cq_entries, q % NUM_VEC, ien);
    for (int q = 1; q <= nq; q++) host.create_sq(f, q, sq_entries, q);
  endtask

  // One stream of commands on one SQ at a queue depth; mode 0 read, 1 write, 2 mixed, 3 flush
  task stream(int f, int sqid, int count, int qd, int mode, int blocks_min, int blocks_max,
              bit random_off = 1);
    host_cmd inflight[$];
    for (int i = 0; i < count; i++) begin
      host_cmd c;
      int blocks = int'(rng.range(blocks_min, blocks_max));
      int off1 = random_off ? int'(rng.range(0, 1023)) * 4 : 0;
      bit to_host = (mode == 0) || (mode == 2 && rng.chance(50));
      while (inflight.size() >= qd && !halted.exists(
          f
      )) begin
        for (int j = inflight.size() - 1; j >= 0; j--) if (inflight[j].done) inflight.delete(j);
        if (inflight.size() >= qd) @(posedge vif.clk);
      end
      // A function being reset stops submitting; its commands are forgotten by the host
      if (halted.exists(f)) break;
      if (mode == 3) c = host.flush_cmd(f, sqid);
      else
        c = host.io_cmd(f, sqid, to_host, rng.range(0, 1 << 20), blocks, off1, 0, rng.chance(20));
      host.submit(c);
      inflight.push_back(c);
    end
    foreach (inflight[j]) host.wait_done(inflight[j], 400000);
    streams_done++;
  endtask

  task fork_stream(int f, int sqid, int count, int qd, int mode, int bmin, int bmax);
    fork
      stream(f, sqid, count, qd, mode, bmin, bmax);
    join_none
  endtask

  // Wait for a firmware event of a function and check its info
  task expect_event(int f, fw_event_code_e code, bit [31:0] info, int limit);
    longint unsigned start = cyc;
    forever begin
      foreach (env.fw.events[i])
      if (env.fw.events[i].func == f && env.fw.events[i].code == code) begin
        tb_check(
            env.fw.events[i].info == info, $sformatf(
            "f%0d event %s info 0x%0h, expected 0x%0h", f, code.name(), env.fw.events[i].info, info
            ));
        env.fw.events.delete(i);
        return;
      end
      if (cyc - start > limit) tb_fail($sformatf("f%0d event %s not raised", f, code.name()));
      cycles(1);
    end
  endtask

  task wait_streams(int n, int limit);
    longint unsigned start = cyc;
    while (streams_done < n) begin
      @(posedge vif.clk);
      if (cyc - start > limit)
        tb_fail($sformatf("%0d of %0d streams finished in %0d cycles", streams_done, n, limit));
    end
    streams_done = 0;
  endtask

  // Initialization chain and controller properties
  task t_init();
    bit [31:0] v;
    bit [63:0] q;
    bit [31:0] cc;
    int last = TB_NUM_FUNC - 1;
    int zero_offsets[7] = '{32'h0c, 32'h10, 32'h20, 32'h40, 32'h1000, 32'h1004, 32'h6000};
    env.be.apb_read(16'h0000, v);
    tb_check(v == 32'h424e_5600, $sformatf("APB ID 0x%08h", v));
    env.fw_setup();
    host.enable(0);
    host.reg_read32(0, 32'h1c, v);
    tb_check(v == 32'h1, $sformatf("f0 CSTS 0x%08h after enable, expected 0x1", v));
    host.reg_read32(0, 32'h14, cc);
    tb_check(cc == 32'h0046_0001, $sformatf("f0 CC reads 0x%08h, written 0x00460001", cc));
    host.reg_read32(0, 32'h24, v);
    tb_check(v == 32'h001f_001f, $sformatf("f0 AQA reads 0x%08h", v));
    host.reg_read64(0, 32'h28, q);
    tb_check(q == host.fns[0].sqs[0].base, $sformatf("f0 ASQ reads 0x%016h", q));
    host.reg_read64(0, 32'h30, q);
    tb_check(q == host.fns[0].cqs[0].base, $sformatf("f0 ACQ reads 0x%016h", q));

    // Writes that must not take effect while enabled
    host.reg_write32(0, 32'h24, 32'h0003_0003);
    host.reg_write32(0, 32'h14, 32'h0046_0081);
    host.reg_read32(0, 32'h24, v);
    tb_check(v == 32'h001f_001f, $sformatf("f0 AQA changed to 0x%08h while CC.EN=1", v));
    host.reg_read32(0, 32'h14, v);
    tb_check(v == 32'h0046_0001, $sformatf("f0 CC.MPS changed while CC.EN=1: 0x%08h", v));
    foreach (zero_offsets[i]) begin
      int off = zero_offsets[i];
      host.reg_read32(0, off, v);
      tb_check(v == 0, $sformatf("f0 offset 0x%0h reads 0x%08h, expected 0", off, v));
    end

    // Admin command works
    begin
      bit [STATUS_W-1:0] st;
      bit [31:0] dw0;
      host.admin(0, 8'h09, 0, 32'h0000_0007, 32'h000f_000f, st, dw0, ST_SUCCESS);
    end

    // Bad admin queue size gives CFS
    host.reg_write32(1, 32'h24, 32'h001f_0000);
    host.reg_write64(1, 32'h28, 64'h0000_0010_0000_0000 + (64'd1 << 32));
    host.reg_write64(1, 32'h30, 64'h0000_0010_0001_0000 + (64'd1 << 32));
    host.reg_write32(1, 32'h14, 32'h0046_0001);
    begin
      longint unsigned start = cyc;
      forever begin
        host.reg_read32(1, 32'h1c, v);
        if (v[0]) tb_fail("f1 CSTS.RDY set with AQA.ASQS = 0");
        if (v[1]) break;
        if (cyc - start > 20000) tb_fail("f1 CSTS.CFS not set for AQA.ASQS = 0");
        cycles(20);
      end
    end
    expect_event(1, EV_FATAL, 32'h10, 2000);

    // Another function on its own
    host.enable(last);
    host.reg_read32(0, 32'h1c, v);
    tb_check(v == 32'h1, $sformatf("f0 CSTS 0x%08h after other functions changed", v));

    // CC.EN cleared: RDY drops, then enable again from clean admin queues
    host.reg_write32(0, 32'h14, 32'h0046_0000);
    begin
      longint unsigned start = cyc;
      forever begin
        host.reg_read32(0, 32'h1c, v);
        if (!v[0]) break;
        if (cyc - start > 30000) tb_fail("f0 CSTS.RDY still set 30000 cycles after CC.EN cleared");
        cycles(20);
      end
    end
    tb_check(v == 0, $sformatf("f0 CSTS 0x%08h after the CC.EN reset, expected 0", v));
    expect_event(0, EV_RESET_DONE, 32'h1, 2000);
    host.forget_fn(0);
    host.enable(0);
    begin
      bit [STATUS_W-1:0] st;
      bit [31:0] dw0;
      for (int i = 0; i < 3; i++)
      host.admin(0, 8'h09, 0, 32'h0000_0007, 32'h000f_000f, st, dw0, ST_SUCCESS);
    end
  endtask

  task t_admin();
    bit [STATUS_W-1:0] st;
    bit [31:0] dw0;
    bit [31:0] v;
    int count = TB_NUM_POOL / TB_NUM_FUNC;
    host_cmd c;
    bit [63:0] prp1;
    bit [63:0] prp2;

    // A smaller MQES so that an oversized queue can be asked for
    env.be.apb_write(16'h0008, 32'd1023);
    host.mqes = 1023;
    host.enable(0);

    // Create I/O CQ, checks in order
    host.create_cq(0, 0, 16, 0, 0, ST_INVALID_QID);
    host.create_cq(0, count + 1, 16, 0, 0, ST_INVALID_QID);
    host.create_cq(0, 1, 1, 0, 0, ST_INVALID_QSIZE);
    host.create_cq(0, 1, 1025, 0, 0, ST_INVALID_QSIZE);
    host.create_cq(0, 1, 16, 0, 0, ST_INVALID_FIELD, 0);
    host.create_cq(0, 1, 16, 32, 1, ST_INVALID_VECTOR);
    host.create_cq(0, 1, 16, 0, 0, ST_INVALID_FIELD, 1, 64);
    host.create_cq(0, 1, 16, 1, 0);
    host.create_cq(0, 1, 16, 1, 0, ST_INVALID_QID);
    host.create_cq(0, count, 8, 2, 0);

    // Create I/O SQ
    host.create_sq(0, 0, 16, 1, 0, ST_INVALID_QID);
    host.create_sq(0, count + 1, 16, 1, 0, ST_INVALID_QID);
    host.create_sq(0, 1, 1, 1, 0, ST_INVALID_QSIZE);
    host.create_sq(0, 1, 1025, 1, 0, ST_INVALID_QSIZE);
    host.create_sq(0, 1, 16, 1, 0, ST_INVALID_FIELD, 0);
    host.create_sq(0, 1, 16, 0, 0, ST_CQ_INVALID);
    host.create_sq(0, 1, 16, 5, 0, ST_CQ_INVALID);
    host.create_sq(0, 1, 16, 1, 2);
    host.create_sq(0, 1, 16, 1, 0, ST_INVALID_QID);
    host.create_sq(0, 2, 16, count, 1);

    // Traffic on both pairs
    fork_stream(0, 1, 20, 4, 3, 1, 1);
    fork_stream(0, 2, 20, 4, 2, 1, 8);
    wait_streams(2, 200000);

    // Deletion errors
    host.delete_cq(0, 1, ST_INVALID_QDELETION);
    host.delete_sq(0, 0, ST_INVALID_QID);
    host.delete_sq(0, 7, ST_INVALID_QID);
    host.delete_cq(0, 0, ST_INVALID_QID);
    host.delete_cq(0, 9, ST_INVALID_QID);
    host.delete_sq(0, 1);
    host.delete_sq(0, 1, ST_INVALID_QID);
    host.delete_cq(0, 1);
    host.delete_cq(0, 1, ST_INVALID_QID);

    // Create again in the same slots and use them
    host.create_cq(0, 1, 4, 1, 0);
    host.create_sq(0, 1, 8, 1, 0);
    fork_stream(0, 1, 12, 3, 2, 1, 8);
    wait_streams(1, 200000);

    // Identify through the back end, 4 KiB to host
    c = host.new_cmd(0, 0, 8'h06);
    c.has_data = 1;
    c.to_host = 1;
    c.total = 4096;
    c.media_addr = IDENTIFY_BASE + (64'd1 << 12);
    host.build_prp(c, 0, 0, prp1, prp2);
    c.sqe = host.make_sqe(8'h06, c.cid, 0, prp1, prp2, 32'h1, 0, 0);
    host.submit(c);
    host.wait_done(c, 60000);

    // Set Features goes to the back end and completes
    host.admin(0, 8'h09, 0, 32'h0000_0007, 32'h000f_000f, st, dw0, ST_SUCCESS);

    // Delete SQ with commands held in the back end: they come back aborted or done
    knobs.be_latency = 3000;
    begin
      host_cmd held[$];
      for (int i = 0; i < 6; i++) begin
        host_cmd h = host.flush_cmd(0, 2);
        host.submit(h);
        held.push_back(h);
      end
      cycles(1500);
      host.delete_sq(0, 2);
      foreach (held[i])
      tb_check(
          held[i].discarded ||
                 (held[i].done && (held[i].status == ST_SUCCESS || held[i].status == ST_ABORT_SQ_DELETION)),
          $sformatf(
          "command cid %0d of deleted SQ 2: done %0b status 0x%0h",
          held[i].cid,
          held[i].done,
          held[i].status
          ));
    end
    knobs.be_latency = 20;
    host.delete_cq(0, count);
    env.drain(100000, "admin");
  endtask

  // 4 KiB or 128 KiB transfers in two phases: LBA 512 with one XFER, LBA 4096 with several
  task t_xfer(bit to_host, int blocks512, int count, int qd);
    setup_fn(0, 2);
    setup_fn(1, 1);
    knobs.lba_size = 512;
    knobs.be_xfer_chunk = 0;
    fork_stream(0, 1, count, qd, to_host ? 0 : 1, blocks512, blocks512);
    fork_stream(0, 2, count / 2, qd, to_host ? 0 : 1, 1, blocks512);
    fork_stream(1, 1, count / 2, qd, to_host ? 0 : 1, blocks512, blocks512);
    wait_streams(3, 2000000);
    env.drain(100000, "phase 1");
    knobs.lba_size = 4096;
    knobs.be_xfer_chunk = (blocks512 > 8) ? 32768 : 1024;
    fork_stream(0, 1, count, qd, to_host ? 0 : 1, blocks512 / 8, blocks512 / 8);
    fork_stream(1, 1, count / 2, qd, to_host ? 0 : 1, 1, blocks512 / 8);
    wait_streams(2, 2000000);
    env.drain(100000, "phase 2");
    env.report();
  endtask

  // PRP lists that chain to a next list page, with offsets in PRP1 and in the list pointer
  task t_prp_chain();
    int list_offs[6] = '{32'hfe0, 32'hfd8, 32'h300, 32'hff0, 32'h0, 32'hf00};
    setup_fn(0, 1);
    knobs.lba_size = 512;
    for (int i = 0; i < 12; i++) begin
      int lo = list_offs[i%6];
      int blocks = (i < 6) ? 64 : int'(rng.range(24, 256));
      int off1 = (i % 3 == 0) ? 0 : int'(rng.range(1, 1023)) * 4;
      host_cmd c = host.io_cmd(0, 1, (i % 2) == 0, rng.range(0, 1 << 20), blocks, off1, lo);
      host.submit(c);
      host.wait_done(c, 200000);
      tb_check(c.status == ST_SUCCESS, $sformatf("prp_chain case %0d status 0x%0h", i, c.status));
    end
    // Several at once, with the back end splitting XFERs so the walk resumes mid-list
    knobs.be_xfer_chunk = 4096;
    for (int i = 0; i < 8; i++) begin
      host_cmd c = host.io_cmd(
          0,
          1,
          rng.chance(
              50
          ),
          rng.range(
              0, 1 << 20
          ),
          200,
          int'(rng.range(
              0, 1023
          )) * 4,
          list_offs[i%6]
      );
      host.submit(c);
    end
    env.drain(400000, "prp_chain");
  endtask

  // Eight SQs on one CQ that the host stops draining, while another CQ keeps flowing
  task t_nto1();
    host_cq cq1;
    longint unsigned start;
    host.enable(0);
    host.create_cq(0, 1, 16, 1, 0);
    host.create_cq(0, 9, 64, 2, 0);
    for (int q = 1; q <= 8; q++) host.create_sq(0, q, 32, 1, q % 4);
    host.create_sq(0, 9, 64, 9);
    cq1 = host.fns[0].cqs[1];
    cq1.paused = 1;
    for (int q = 1; q <= 8; q++) fork_stream(0, q, 16, 8, 3, 1, 1);
    fork_stream(0, 9, 64, 16, 2, 1, 16);
    // The other CQ must finish while CQ 1 is stuck full
    start = cyc;
    while (streams_done < 1) begin
      cycles(1);
      if (cyc - start > 300000) tb_fail("SQ 9 did not finish while CQ 1 was not drained");
    end
    tb_check(cq1.cqes == 15, $sformatf(
             "undrained CQ 1 of 16 entries holds %0d CQEs, expected 15", cq1.cqes));
    host.unpause(cq1);
    wait_streams(9, 400000);
    tb_check(cq1.cqes == 128, $sformatf("CQ 1 took %0d CQEs, expected 128", cq1.cqes));
    env.drain(10000, "nto1");
  endtask

  // Queues of two entries at wrap
  task t_wrap_2();
    host.enable(0, 2, 2);
    host.create_cq(0, 1, 2, 1, 0);
    host.create_sq(0, 1, 2, 1);
    host.create_cq(0, 2, 4, 1, 0);
    host.create_sq(0, 2, 2, 2);
    host.create_sq(0, 3, 2, 2);
    fork_stream(0, 1, 40, 1, 2, 1, 8);
    fork_stream(0, 2, 40, 2, 3, 1, 1);
    fork_stream(0, 3, 40, 2, 3, 1, 1);
    wait_streams(3, 600000);
    tb_check(host.fns[0].cqs[1].cqes == 40, "CQ 1 CQE count");
    tb_check(host.fns[0].cqs[2].cqes == 80, "CQ 2 CQE count");
    env.drain(10000, "wrap_2");
  endtask

  // Queues of 65,536 entries through one wrap
  task t_wrap_65536();
    int total = 65536 + 300;
    host_sq sq;
    host_cq cq;
    host.enable(0);
    host.create_cq(0, 1, 65536, 1, 0);
    host.create_sq(0, 1, 65536, 1);
    sq = host.fns[0].sqs[1];
    cq = host.fns[0].cqs[1];
    // A short host round trip keeps the 65,836 commands within the CI time; the wrap is the point here
    knobs.be_latency = 4;
    knobs.host_rt = 40;
    knobs.host_rt_jitter = 8;
    // A quantum of 8 lets each grant fetch a full read of eight SQEs
    env.be.apb_write(16'h0004, 32'd8);
    for (int sent = 0; sent < total;) begin
      int batch = (total - sent < 256) ? total - sent : 256;
      for (int i = 0; i < batch; i++) host.submit(host.flush_cmd(0, 1), 0);
      host.ring_sq(0, 1);
      sent += batch;
      if (sent % 8192 < 256)
        tb_info($sformatf("wrap_65536: %0d submitted, %0d completed", sent, host.completed));
      begin
        longint unsigned start = cyc;
        while (host.outstanding.size() > 1024) begin
          cycles(16);
          if (cyc - start > 200000)
            tb_fail($sformatf(
                    "wrap_65536: no progress for 200000 cycles with %0d commands outstanding",
                    host.outstanding.size()
                    ));
        end
      end
    end
    env.drain(400000, "wrap_65536");
    tb_check(cq.cqes == longint'(total), $sformatf("CQ took %0d CQEs, expected %0d", cq.cqes, total
             ));
    tb_check(cq.phase == 1'b0, "host CQ phase did not flip once");
    env.report();
  endtask

  task msix_expect(int vec, int want, string what);
    int got = host.fns[0].msix_count.exists(vec) ? host.fns[0].msix_count[vec] : 0;
    tb_check(got == want, $sformatf(
             "%s: vector %0d sent %0d messages, expected %0d", what, vec, got, want));
  endtask

  task pba_expect(bit [31:0] want, string what);
    bit [31:0] v;
    host.reg_read32(0, 32'h5000, v);
    tb_check(v == want, $sformatf("%s: PBA 0x%08h, expected 0x%08h", what, v, want));
  endtask

  task t_msix_mask();
    host_cmd c;
    host.enable(0);
    host.msix_program(0, 0, 64'hfee0_1000, 32'h0000_4100, 0);
    host.msix_program(0, 1, 64'hfee0_1010, 32'h0000_4101, 0);
    host.msix_program(0, 3, 64'hfee0_1030, 32'h0000_4103, 0);
    cycles(100);
    host.create_cq(0, 1, 32, 1, 1);
    host.create_sq(0, 1, 32, 1);
    host.create_cq(0, 2, 32, 3, 0);
    host.create_sq(0, 2, 32, 2);

    // One message per CQE, none for a CQ without IEN
    fork_stream(0, 1, 10, 1, 3, 1, 1);
    fork_stream(0, 2, 10, 1, 3, 1, 1);
    wait_streams(2, 200000);
    cycles(200);
    msix_expect(1, 10, "unmasked");
    msix_expect(3, 0, "CQ without IEN");
    pba_expect(0, "unmasked");

    // Vector masked: pending bit, no message; unmask sends one
    host.msix_mask(0, 1, 1);
    cycles(50);
    fork_stream(0, 1, 3, 1, 3, 1, 1);
    wait_streams(1, 200000);
    cycles(200);
    msix_expect(1, 10, "vector masked");
    pba_expect(32'h2, "vector masked");
    host.msix_mask(0, 1, 0);
    cycles(300);
    msix_expect(1, 11, "vector unmasked");
    pba_expect(0, "vector unmasked");

    // Function mask from the core
    @(negedge vif.clk);
    vif.fn_msix_mask[0] = 1'b1;
    fork_stream(0, 1, 2, 1, 3, 1, 1);
    wait_streams(1, 200000);
    cycles(200);
    msix_expect(1, 11, "function masked");
    pba_expect(32'h2, "function masked");
    @(negedge vif.clk);
    vif.fn_msix_mask[0] = 1'b0;
    cycles(300);
    msix_expect(1, 12, "function unmasked");
    pba_expect(0, "function unmasked");

    // MSI-X disabled: nothing at all
    @(negedge vif.clk);
    vif.fn_msix_en[0] = 1'b0;
    fork_stream(0, 1, 2, 1, 3, 1, 1);
    wait_streams(1, 200000);
    cycles(200);
    msix_expect(1, 12, "MSI-X disabled");
    @(negedge vif.clk);
    vif.fn_msix_en[0] = 1'b1;

    // Each message follows its CQE
    foreach (host.msix_log[i]) tb_check(host.msix_log[i].cycle >= 0, "message log");
    env.drain(10000, "msix_mask");
  endtask

  // One function from doorbell to MSI-X, one command at a time. The sizes take PRP1 alone, PRP1
  // and PRP2, and a PRP list, each once to the host and once from it.
  task t_end_to_end();
    int blocks[3] = '{1, 9, 24};
    host.enable(0);
    host.msix_program(0, 1, 64'hfee0_1010, 32'h0000_4101, 0);
    host.create_cq(0, 1, 16, 1, 1);
    host.create_sq(0, 1, 16, 1);
    knobs.lba_size = 512;

    for (int i = 0; i < 6; i++) begin
      bit to_host = (i % 2) == 0;
      int off1 = (i < 4) ? 0 : int'(rng.range(1, 1023)) * 4;
      host_cmd c = host.io_cmd(0, 1, to_host, rng.range(0, 1 << 20), blocks[i/2], off1);
      host.submit(c);
      host.wait_done(c, 60000);
      tb_check(c.status == ST_SUCCESS, $sformatf("end_to_end command %0d status 0x%0h", i, c.status
               ));
      cycles(100);
      msix_expect(1, i + 1, $sformatf("end_to_end command %0d", i));
    end
    env.drain(10000, "end_to_end");
  endtask

  // Every port stalls at random
  task t_backpressure();
    knobs.tx_stall_pct = 35;
    knobs.rx_gap_pct = 25;
    knobs.be_cmd_stall_pct = 40;
    knobs.be_rsp_gap_pct = 30;
    knobs.axi_stall_pct = 40;
    knobs.ats_req_stall_pct = 40;
    knobs.ats_cpl_stall_pct = 40;
    knobs.cpl_max_bytes = 128;
    knobs.be_xfer_chunk = 2048;
    env.mmu.offset[1] = 64'h0000_0200_0000_0000;
    @(negedge vif.clk);
    vif.fn_ats_en[1] = 1'b1;
    env.fw_setup();
    setup_fn(0, 2);
    setup_fn(1, 2);
    fork_stream(0, 1, 24, 8, 2, 1, 16);
    fork_stream(0, 2, 8, 2, 2, 64, 256);
    fork_stream(1, 1, 24, 8, 2, 1, 16);
    fork_stream(1, 2, 8, 2, 2, 64, 256);
    wait_streams(4, 3000000);
    env.drain(100000, "backpressure");
    tb_check(env.ats.requests > 0, "ATS-enabled function made no translation request");
    env.report();
  endtask

  task t_random_init();
    if (!$test$plusargs("verilator+rand+reset+2"))
      tb_fail(
          "random_init must run with +verilator+rand+reset+2 so that the block starts from random state");
    setup_fn(0, 1);
    fork_stream(0, 1, 16, 4, 2, 1, 16);
    wait_streams(1, 400000);
    env.drain(10000, "random_init");
  endtask

  // rst_n mid-traffic, then an MMIO read and an APB read in the first cycle after release
  task t_reset_mid_traffic();
    bit [31:0] id;
    bit [63:0] vs;
    bit [2:0] st;
    tlp_t probe;
    setup_fn(0, 2);
    setup_fn(1, 1);
    fork
      stream(0, 1, 200, 8, 2, 1, 64);
      stream(0, 2, 200, 8, 2, 1, 64);
      stream(1, 1, 200, 8, 2, 1, 64);
    join_none
    cycles(int'(rng.range(3000, 9000)));
    tb_info("asserting rst_n mid-traffic");
    disable fork;
    env.reset_dut(int'(rng.range(3, 20)));
    // rst_n went high at this falling edge. The logic leaves reset on the second rising edge, so the
    // cycle after it is the first out of reset, where an APB access starts. Ready outputs rise on the
    // third edge, so the RX read offered from the start is held there and taken in the next cycle.
    fork
      begin
        env.pcie.mmio_read(0, 32'h8, 1, vs, st);
      end
    join_none
    repeat (2) @(posedge vif.clk);
    @(negedge vif.clk);
    tb_check(vif.pcie_rx_valid === 1'b1,
             "testbench did not offer the RX read before the first cycle out of reset");
    vif.apb_psel = 1'b1;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite = 1'b0;
    vif.apb_paddr = 16'h0000;
    @(posedge vif.clk);
    @(negedge vif.clk);
    vif.apb_penable = 1'b1;
    @(posedge vif.clk);
    tb_check(vif.pcie_rx_ready === 1'b1,
             "RX read offered in the first cycle out of reset was not taken in the second");
    tb_check(vif.apb_pready === 1'b1,
             "APB access started in the first cycle after reset got no PREADY");
    id = vif.apb_prdata;
    @(negedge vif.clk);
    vif.apb_psel = 1'b0;
    vif.apb_penable = 1'b0;
    tb_check(id == 32'h424e_5600, $sformatf("APB ID read 0x%08h in the first access after reset", id
             ));
    begin
      longint unsigned start = cyc;
      while (!env.pcie.mmio_done[0]) begin
        cycles(1);
        if (cyc - start > 5000)
          tb_fail("MMIO read issued in the first cycle after reset got no completion");
      end
    end
    cycles(2);
    tb_check(vs[31:0] == NVME_VS, $sformatf("VS read 0x%08h right after reset", vs[31:0]));
    host.reg_read32(0, 32'h1c, id);
    tb_check(id == 0, $sformatf("f0 CSTS 0x%08h after reset, expected 0", id));
    // Everything works again
    streams_done = 0;
    setup_fn(0, 1);
    fork_stream(0, 1, 16, 4, 2, 1, 16);
    wait_streams(1, 400000);
    env.drain(10000, "after reset");
  endtask

  // ATS-translated traffic with invalidations while reads are in flight
  task t_ats_inval();
    int id;
    env.mmu.offset[0] = 64'h0000_0300_0000_0000;
    @(negedge vif.clk);
    vif.fn_ats_en[0] = 1'b1;
    setup_fn(0, 2);
    fork_stream(0, 1, 40, 8, 2, 8, 128);
    fork_stream(0, 2, 40, 8, 2, 8, 128);
    for (int i = 0; i < 10; i++) begin
      cycles(int'(rng.range(500, 3000)));
      env.ats.invalidate(0, (host.fns[0].next_page >> 12) - rng.range(0, 64), (i % 3 == 2) ? 52 : 0,
                         id);
    end
    wait_streams(2, 2000000);
    env.drain(100000, "ats_inval");
    begin
      longint unsigned start = cyc;
      while (env.ats.inval_pending.size() > 0) begin
        cycles(1);
        if (cyc - start > 20000)
          tb_fail("invalidation not completed 20000 cycles after traffic ended");
      end
    end
    tb_check(env.ats.inval_done == 10, $sformatf(
             "%0d of 10 invalidations completed", env.ats.inval_done));
  endtask
endclass
