// Error injection, firmware register and random tests

// Error placement of one command of prp_err_list_stop and the list qwords it may have read
class prp_list_case;
  string what;
  int func;
  host_cmd cmd;
  bit [STATUS_W-1:0] status;
  // List qwords in walk order: each list page's first qword address, its qword count, and the
  // walk position of that first qword
  longint unsigned start[$];
  int len[$];
  int first[$];
  // A list read starting at this walk position or later is past the block after the error
  int limit;
  // Walk position whose list read is slowed or failed, -1 for none, and the fault put on it
  int fault_pos = -1;
  int fault;
  int reads;
  int last_pos = -1;

  function int pos_of(longint unsigned iova);
    foreach (start[i])
      if (iova >= start[i] && iova < start[i] + 8 * longint'(len[i]))
        return first[i] + int'((iova - start[i]) / 8);
    return -1;
  endfunction

  function longint unsigned addr_of(int pos);
    for (int i = start.size() - 1; i >= 0; i--)
      if (pos >= first[i]) return start[i] + 8 * longint'(pos - first[i]);
    return start[0];
  endfunction
endclass

class tb_tests_err extends tb_tests;
  int streams_submitted[int];
  int faults_injected;

  // Function resets of the random test
  localparam int RESET_NONE = -1;
  localparam int RESET_FLR = 0;
  localparam int RESET_CC = 1;
  localparam int RESET_SHN_NORMAL = 2;
  localparam int RESET_SHN_ABRUPT = 3;
  localparam int RESET_KINDS = 4;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "fw_regs": t_fw_regs();
      "evq_flood": t_evq_flood();
      "bad_doorbell": t_bad_doorbell();
      "err_data": t_err_data();
      "err_poison": t_err_poison();
      "err_ats": t_err_ats();
      "err_bme": t_err_bme();
      "random_err": t_random_err();
      "cc_clear_doorbell": t_cc_clear_doorbell();
      "prp_err_list_stop": t_prp_err_list_stop();
      "shst_time_normal": t_shst_time(0);
      "shst_time_abrupt": t_shst_time(1);
      default: found = 0;
    endcase
  endtask

  // APB helpers

  function int fn_reg(int f, int off);
    return 16'h1000 + 16'h40 * f + off;
  endfunction

  task apb_expect(int addr, bit [31:0] want, string what);
    bit [31:0] v;
    bit slverr;
    env.be.apb_access(0, addr, 0, v, slverr);
    tb_check(!slverr, $sformatf("%s: APB read of 0x%04h got PSLVERR", what, addr));
    tb_check(v == want, $sformatf("%s: APB 0x%04h reads 0x%08h, expected 0x%08h", what, addr, v,
                                  want));
  endtask

  task apb_write_ok(int addr, bit [31:0] data, string what);
    bit [31:0] v;
    bit slverr;
    env.be.apb_access(1, addr, data, v, slverr);
    tb_check(!slverr, $sformatf("%s: APB write of 0x%04h got PSLVERR", what, addr));
  endtask

  // Reset values and writable bits from the firmware register tables
  function bit [31:0] fn_reset_value(int f, int off);
    case (off)
      'h00: return {5'h0, 11'(TB_NUM_POOL / TB_NUM_FUNC), 6'h0, 10'(f * (TB_NUM_POOL / TB_NUM_FUNC))};
      'h04: return 32'h0007_0001;
      'h0c: return 32'd32;
      'h18: return {21'h0, 3'd1, 1'b0, 7'(2 * f)};
      'h1c: return 32'd4;
      default: return 32'h0;
    endcase
  endfunction

  function bit [31:0] fn_writable(int off);
    case (off)
      'h00: return 32'h07ff_03ff;
      'h04: return 32'h0007_000f;
      'h08: return 32'h00ff_ffff;
      'h0c: return 32'h0000_0fff;
      'h10, 'h14: return 32'hffff_ffff;
      'h18: return 32'h0000_077f;
      'h1c: return 32'h0000_001f;
      'h20: return 32'h0000_ffff;
      'h24: return 32'hffff_00ff;
      default: return 32'h0;
    endcase
  endfunction

  task wait_csts(int f, bit [31:0] mask, bit [31:0] want, int limit, string what);
    bit [31:0] v;
    longint unsigned start = cyc;
    forever begin
      host.reg_read32(f, 32'h1c, v);
      if ((v & mask) == want) return;
      if (cyc - start > limit)
        tb_fail($sformatf("%s: f%0d CSTS 0x%08h after %0d cycles, expected 0x%0h under mask 0x%0h",
                          what, f, v, limit, want, mask));
      cycles(20);
    end
  endtask

  // Controller reset by CC.EN cleared, after which the host forgets the function
  task cc_reset(int f);
    host.reg_write32(f, 32'h14, 32'h0046_0000);
    wait_csts(f, 32'hf, 32'h0, 60000, "CC.EN cleared");
    host.forget_fn(f);
  endtask

  task flr_reset(int f);
    int done_before = env.pcie.flr_done_count.exists(f) ? env.pcie.flr_done_count[f] : 0;
    longint unsigned start = cyc;
    env.pcie.flr_pulse(f);
    while (!env.pcie.flr_done_count.exists(f) || env.pcie.flr_done_count[f] == done_before) begin
      cycles(1);
      if (cyc - start > 100000) tb_fail($sformatf("f%0d FLR not done in 100000 cycles", f));
    end
    host.forget_fn(f);
  endtask

  // Normal shutdown: fetching stops, fetched commands complete, and SHST reaches 10b once
  // firmware has taken EV_SHUTDOWN and written SHN_ACK. CC.EN cleared then resets the function.
  task shutdown_normal_reset(int f);
    bit [31:0] info;
    host.reg_write32(f, 32'h14, 32'h0046_4001);
    wait_csts(f, 32'hd, 32'h9, 400000, "normal shutdown");
    take_event(f, EV_SHUTDOWN, 4000, info);
    foreach (host.outstanding[k])
    if (host.outstanding[k].func == f)
      tb_check(host.outstanding[k].fetch_mrd_cycle < 0 && !host.outstanding[k].dispatched,
               $sformatf("f%0d sq%0d cid %0d fetched but not completed at SHST 10b", f,
                         host.outstanding[k].sqid, host.outstanding[k].cid));
    cc_reset(f);
    take_event(f, EV_RESET_DONE, 4000, info);
    tb_check(info == 32'h1, $sformatf("f%0d EV_RESET_DONE info 0x%0h after a normal shutdown", f,
                                      info));
  endtask

  // Abrupt shutdown: the reset sequence with CC.EN still set, SHST 10b and RDY 1, then CC.EN
  // cleared runs the sequence again and clears CSTS
  task shutdown_abrupt_reset(int f);
    bit [31:0] info;
    bit [31:0] v;
    host.reg_write32(f, 32'h14, 32'h0046_8001);
    wait_csts(f, 32'hc, 32'h8, 200000, "abrupt shutdown");
    host.reg_read32(f, 32'h1c, v);
    tb_check(v[3:0] == 4'h9, $sformatf("f%0d CSTS 0x%08h after an abrupt shutdown", f, v));
    take_event(f, EV_RESET_DONE, 4000, info);
    tb_check(info == 32'h8, $sformatf("f%0d EV_RESET_DONE info 0x%0h after an abrupt shutdown", f,
                                      info));
    host.forget_fn(f);
    cc_reset(f);
    take_event(f, EV_RESET_DONE, 4000, info);
    tb_check(info == 32'h1, $sformatf(
             "f%0d EV_RESET_DONE info 0x%0h for CC.EN cleared after an abrupt shutdown", f, info));
  endtask

  // Remove the oldest firmware event of f with this code
  task take_event(int f, fw_event_code_e code, int limit, output bit [31:0] info);
    longint unsigned start = cyc;
    forever begin
      foreach (env.fw.events[i])
      if (env.fw.events[i].func == f && env.fw.events[i].code == code) begin
        info = env.fw.events[i].info;
        env.fw.events.delete(i);
        return;
      end
      if (cyc - start > limit) tb_fail($sformatf("f%0d event %s not raised", f, code.name()));
      cycles(1);
    end
  endtask

  function int events_of(int f, fw_event_code_e code);
    int n = 0;
    foreach (env.fw.events[i]) if (env.fw.events[i].func == f && env.fw.events[i].code == code) n++;
    return n;
  endfunction

  task expect_status(host_cmd c, bit [STATUS_W-1:0] want, string what);
    host.wait_done(c, 200000);
    tb_check(c.status == want, $sformatf("%s: f%0d cid %0d status 0x%04h, expected 0x%04h", what,
                                         c.func, c.cid, c.status, want));
  endtask

  function void expect_fault(host_cmd c, bit [STATUS_W-1:0] status);
    c.exp_status = status;
    c.alt_status = status;
    c.fixed_status = 1;
  endfunction

  // One clean command shows that a function still works after a fault
  task clean_cmd(int f, int sqid, string what);
    host_cmd c = host.io_cmd(f, sqid, rng.chance(50), rng.range(0, 1 << 20), 8);
    c.fixed_status = 1;
    host.submit(c);
    expect_status(c, ST_SUCCESS, what);
  endtask

  // Firmware registers: reset values, access types, unmapped addresses, BAR0 CAP and RX drops
  task t_fw_regs();
    int global_off[14] = '{'h00, 'h04, 'h08, 'h0c, 'h10, 'h14, 'h18, 'h20, 'h24, 'h28, 'h2c,
                           'h30, 'h38, 'h34};
    bit [31:0] global_reset[14] = '{32'h424e_5600, 32'd1, 32'hffff, 32'h0428, 32'd100_000,
                                    32'd1_000_000, 32'd1000, 0, 0, 0, 0, 0, 32'h0200, 0};
    bit [31:0] global_mask[14] = '{0, 32'hff, 32'hffff, 32'h0fff, 32'h00ff_ffff, 32'h00ff_ffff,
                                   32'h3ff, 0, 0, 0, 32'h1, 0, 32'h1fff, 0};
    int unmapped[12] = '{'h001c, 'h0040, 'h003c, 'h0100, 'h0ffc, 'h0002, 'h1034, 'h103c,
                         'h1000 + 'h40 * 63 + 'h34, 'h1001, 'h1000 + 'h40 * TB_NUM_FUNC, 'hfffc};
    bit [31:0] v;
    bit slverr;
    bit [63:0] cap;

    // Reset values, SHN_ACK aside because it is write-only
    for (int i = 0; i < 13; i++) apb_expect(global_off[i], global_reset[i], "global reset value");
    for (int f = 0; f < TB_NUM_FUNC; f++)
      for (int off = 0; off < 'h30; off += 4) apb_expect(fn_reg(f, off), fn_reset_value(f, off),
                                                         $sformatf("f%0d reset value", f));
    tb_check(vif.fw_irq == 1'b0, "fw_irq high out of reset");

    // Global registers: ones, zeros, then the reset value back
    for (int i = 0; i < 13; i++) begin
      int a = global_off[i];
      if (a == 'h24) continue;
      apb_write_ok(a, 32'hffff_ffff, "global write");
      apb_expect(a, global_mask[i] == 0 ? global_reset[i] : global_mask[i], "global ones");
      apb_write_ok(a, 32'h0, "global write");
      apb_expect(a, global_mask[i] == 0 ? global_reset[i] : 32'h0, "global zeros");
      apb_write_ok(a, global_reset[i], "global restore");
      apb_expect(a, global_reset[i], "global restore");
    end
    apb_write_ok('h0024, 32'hffff_ffff, "EVQ_POP write");
    apb_expect('h0020, 0, "EVQ_STATUS after an EVQ_POP write");
    apb_write_ok('h0034, 32'(TB_NUM_FUNC - 1), "SHN_ACK write");

    // Per-function registers of every function
    for (int f = 0; f < TB_NUM_FUNC; f++) begin
      for (int off = 0; off < 'h2c; off += 4) begin
        apb_write_ok(fn_reg(f, off), 32'hffff_ffff, "function write");
        apb_expect(fn_reg(f, off), off == 'h28 ? 32'h0 : fn_writable(off),
                   $sformatf("f%0d ones", f));
        apb_write_ok(fn_reg(f, off), 32'h0, "function write");
        apb_expect(fn_reg(f, off), 32'h0, $sformatf("f%0d zeros", f));
        apb_write_ok(fn_reg(f, off), fn_reset_value(f, off), "function restore");
        apb_expect(fn_reg(f, off), fn_reset_value(f, off), $sformatf("f%0d restore", f));
      end
      apb_write_ok(fn_reg(f, 'h2c), 32'hffff_ffff, "BADDB_STATUS write");
      apb_expect(fn_reg(f, 'h2c), 32'h0, $sformatf("f%0d BADDB_STATUS with nothing recorded", f));
    end

    // Unmapped and misaligned addresses
    foreach (unmapped[i]) begin
      env.be.apb_access(0, unmapped[i], 0, v, slverr);
      tb_check(slverr && v == 0, $sformatf("APB read of unmapped 0x%04h: PSLVERR %0b data 0x%08h",
                                           unmapped[i], slverr, v));
      env.be.apb_access(1, unmapped[i], 32'hffff_ffff, v, slverr);
      tb_check(slverr, $sformatf("APB write of unmapped 0x%04h without PSLVERR", unmapped[i]));
    end
    apb_expect('h0004, 32'd1, "QSCALE after unmapped writes");
    apb_expect(fn_reg(63, 'h2c), 32'h0, "f63 BADDB_STATUS after unmapped writes");

    // BAR0 CAP follows CAP_MQES and CAP_MISC
    env.be.apb_write('h0008, 32'h0000_03ff);
    env.be.apb_write('h000c, 32'h0000_0320);
    host.reg_read64(7, 0, cap);
    tb_check(cap[15:0] == 16'h03ff && cap[31:24] == 8'h20 && cap[55:52] == 4'd3,
             $sformatf("f7 CAP 0x%016h after CAP_MQES 3FFh and CAP_MISC 0320h", cap));
    env.be.apb_write('h0008, 32'h0000_ffff);
    env.be.apb_write('h000c, 32'h0000_0428);
    host.reg_read64(7, 0, cap);
    tb_check(cap[15:0] == 16'hffff && cap[31:24] == 8'h28 && cap[55:52] == 4'd4,
             $sformatf("f7 CAP 0x%016h after restore", cap));

    rx_drops();
  endtask

  // Six TLPs that RX must drop and count, and a long BAR0 read answered with UR
  task rx_drops();
    tlp_t t[$];
    tlp_t x;
    longint unsigned base = env.pcie.bar_base(3);
    int tag = -1;
    longint unsigned start;

    x = env.pcie.mk_mem(1, 3, base + 'h20, 1, 4'hf, 4'h0, 0);
    x.bar = 2;
    x.data.push_back(32'h1);
    t.push_back(x);
    x = env.pcie.mk_mem(1, 3, base + 'h20, 3, 4'hf, 4'hf, 0);
    repeat (3) x.data.push_back(32'h1);
    t.push_back(x);
    x = env.pcie.mk_mem(1, 3, base + 'h20, 1, 4'hf, 4'h0, 0);
    x.hdr[0][14] = 1'b1;
    x.data.push_back(32'h1);
    t.push_back(x);
    x = env.pcie.mk_mem(1, 3, base + 'h20, 1, 4'hf, 4'hf, 0);
    x.data.push_back(32'h1);
    t.push_back(x);
    x = env.pcie.mk_mem(0, 3, 64'h0, 1, 4'hf, 4'h0, 0);
    x.hdr_dw = 4;
    x.hdr[0] = pcie_bfm::dw0(8'h30, 2'b00, 0);
    t.push_back(x);
    x = env.pcie.mk_mem(0, 3, 64'h0, 1, 4'hf, 4'h0, 0);
    x.hdr[0] = pcie_bfm::dw0(8'h04, 2'b00, 1);
    t.push_back(x);
    foreach (t[i]) env.pcie.rx_q.push_back(t[i]);
    start = cyc;
    while (t[t.size()-1].last_cycle < 0) begin
      cycles(1);
      if (cyc - start > 5000) tb_fail("dropped TLPs never taken by RX");
    end
    cycles(50);
    apb_expect('h0030, t.size(), "RX_DROP_COUNT");

    // A four-dword MRd to BAR0 gets a Cpl with status UR
    for (int i = 0; i < 16; i++) if (!env.pcie.mmio_busy[i] && tag < 0) tag = i;
    env.pcie.mmio_busy[tag] = 1;
    env.pcie.mmio_done[tag] = 0;
    env.pcie.mmio_func[tag] = 3;
    env.pcie.mmio_off[tag] = 0;
    env.pcie.mmio_ndw[tag] = 4;
    env.pcie.rx_q.push_back(env.pcie.mk_mem(0, 3, base, 4, 4'hf, 4'hf, 8'(tag)));
    start = cyc;
    while (!env.pcie.mmio_done[tag]) begin
      cycles(1);
      if (cyc - start > 5000) tb_fail("four-dword BAR0 read got no completion");
    end
    tb_check(env.pcie.mmio_status[tag] == CPL_UR, $sformatf(
             "four-dword BAR0 read completed with status %0d, expected UR",
             env.pcie.mmio_status[tag]));
    env.pcie.mmio_busy[tag] = 0;
    apb_expect('h0030, t.size(), "RX_DROP_COUNT after the UR read");
  endtask

  // Event queue: one function floods bad doorbells while another function's timeout still lands
  task t_evq_flood();
    int flooder = (TB_NUM_FUNC > 9) ? 9 : 1;
    int victim = (TB_NUM_FUNC > 10) ? 10 : 2;
    int shared = 128 - TB_NUM_FUNC;
    int flood_count = 0;
    int timeout_count = 0;
    int other_count = 0;
    bit [31:0] v;
    host_cmd c;

    host.enable(flooder);
    setup_fn(victim, 1);

    // The sticky flag is cleared after each record, so every bad doorbell raises one event
    for (int i = 0; i < shared + 6; i++) begin
      tlp_t t = env.pcie.mmio_write(flooder, 'h1000 + 8 * 5, 64'(i), 1);
      longint unsigned start = cyc;
      while (t.last_cycle < 0) cycles(1);
      forever begin
        env.be.apb_read(fn_reg(flooder, 'h2c), v);
        if (v[0]) break;
        if (cyc - start > 2000) tb_fail($sformatf("bad doorbell %0d of f%0d not recorded", i,
                                                  flooder));
      end
      cycles(20);
      env.be.apb_read(fn_reg(flooder, 'h2c), v);
      tb_check(v[8] == (i > shared), $sformatf(
               "f%0d overflow flag %0b after %0d events in a queue with %0d shared entries",
               flooder, v[8], i + 1, shared));
      env.be.apb_write(fn_reg(flooder, 'h2c), 32'h1);
    end
    apb_expect('h0020, shared + 1, "EVQ_STATUS after the flood");
    tb_check(vif.fw_irq == 1'b0, "fw_irq high with IRQ_EN clear");

    // A command timeout of the other function finds its reserved entry
    env.be.apb_write('h0018, 32'd100);
    env.be.apb_write(fn_reg(victim, 'h20), 32'd2);
    c = host.flush_cmd(victim, 1);
    c.be_hold = 12000;
    host.submit(c);
    begin
      longint unsigned start = cyc;
      forever begin
        env.be.apb_read('h0020, v);
        if (v == shared + 2) break;
        if (cyc - start > 11000) tb_fail($sformatf(
              "f%0d command timeout not queued beside the flood (EVQ_STATUS %0d)", victim, v));
        cycles(50);
      end
    end
    host.wait_done(c, 20000);
    env.be.apb_write(fn_reg(victim, 'h20), 32'd0);

    // fw_irq follows IRQ_EN and the queue, and each pop gives function, code and info
    env.be.apb_write('h002c, 32'h1);
    cycles(2);
    tb_check(vif.fw_irq == 1'b1, "fw_irq low with IRQ_EN set and events queued");
    for (int i = 0; i < shared + 2; i++) begin
      bit [31:0] pop;
      bit [31:0] info;
      env.be.apb_read('h0024, pop);
      env.be.apb_read('h0028, info);
      tb_check(pop[31], $sformatf("EVQ_POP %0d of %0d not valid", i + 1, shared + 2));
      if (pop[21:16] == flooder && pop[3:0] == EV_BAD_DOORBELL) begin
        tb_check(info[1:0] == BADDB_NO_QUEUE, $sformatf("bad doorbell event info 0x%0h", info));
        flood_count++;
      end else if (pop[21:16] == victim && pop[3:0] == EV_TIMEOUT) begin
        tb_check(info == c.be_tag, $sformatf("timeout event info 0x%0h, command tag %0d", info,
                                             c.be_tag));
        timeout_count++;
      end else begin
        other_count++;
      end
    end
    tb_check(flood_count == shared + 1 && timeout_count == 1 && other_count == 0, $sformatf(
             "popped %0d flood events (expected %0d), %0d timeouts (expected 1), %0d others",
             flood_count, shared + 1, timeout_count, other_count));
    env.be.apb_read('h0024, v);
    tb_check(!v[31], $sformatf("EVQ_POP 0x%08h from an empty queue", v));
    apb_expect('h0020, 0, "EVQ_STATUS after popping");
    cycles(2);
    tb_check(vif.fw_irq == 1'b0, "fw_irq high with the queue empty");

    // Overflow clears by writing one, and the function reports again
    env.be.apb_write(fn_reg(flooder, 'h2c), 32'h100);
    apb_expect(fn_reg(flooder, 'h2c), 32'h0, "BADDB_STATUS after clearing the overflow");
    void'(env.pcie.mmio_write(flooder, 'h1000 + 8 * 5, 64'd7, 1));
    env.fw.enabled = 1;
    expect_event(flooder, EV_BAD_DOORBELL, BADDB_NO_QUEUE, 3000);
    apb_expect(fn_reg(flooder, 'h28), {16'd5, 16'd7}, "BADDB_VALUE after the flood");
  endtask

  // One invalid doorbell, its event and record, then the sticky flag cleared
  task bad_db(int f, bit is_cq, int qid, int value, baddb_reason_e reason, string what);
    bit [31:0] v;
    tlp_t t = env.pcie.mmio_write(f, 'h1000 + 8 * qid + (is_cq ? 4 : 0), 64'(value), 1);
    expect_event(f, EV_BAD_DOORBELL, 32'(reason), 3000);
    apb_expect(fn_reg(f, 'h28), {16'(qid), 16'(value)}, {what, ": BADDB_VALUE"});
    env.be.apb_read(fn_reg(f, 'h2c), v);
    tb_check(v[3:0] == {2'(reason), is_cq, 1'b1} && !v[8], $sformatf(
             "%s: BADDB_STATUS 0x%08h, expected reason %0d CQ %0b sticky", what, v, reason, is_cq));
    env.be.apb_write(fn_reg(f, 'h2c), 32'h1);
    env.be.apb_read(fn_reg(f, 'h2c), v);
    tb_check(!v[0], $sformatf("%s: sticky flag still set after write one to clear", what));
  endtask

  // Invalid doorbells of every kind, each reported once to firmware
  task t_bad_doorbell();
    int f = (TB_NUM_FUNC > 5) ? 5 : 1;
    int idle = (TB_NUM_FUNC > 6) ? 6 : 2;
    int beyond = (TB_NUM_POOL / TB_NUM_FUNC) + 1;
    host_cq cq;
    bit [31:0] v;

    env.fw_setup();
    setup_fn(f, 1, 16, 16);
    fork_stream(f, 1, 3, 1, 3, 1, 1);
    wait_streams(1, 100000);
    cycles(200);
    cq = host.fns[f].cqs[1];

    bad_db(f, 0, 1, 16, BADDB_RANGE, "SQ tail equal to the size");
    bad_db(f, 0, 1, 40, BADDB_RANGE, "SQ tail beyond the size");
    bad_db(f, 0, 0, 32, BADDB_RANGE, "admin SQ tail equal to the size");
    bad_db(f, 1, 1, 17, BADDB_RANGE, "CQ head beyond the size");
    bad_db(f, 1, 1, (cq.head + 2) % cq.entries, BADDB_PASSES_HEAD, "CQ head past the tail");
    bad_db(f, 0, 2, 1, BADDB_NO_QUEUE, "SQ never created");
    bad_db(f, 1, 3, 0, BADDB_NO_QUEUE, "CQ never created");
    bad_db(f, 0, beyond, 0, BADDB_NO_QUEUE, "SQ beyond the pool count");
    bad_db(f, 1, 1000, 1, BADDB_NO_QUEUE, "CQ far beyond the pool count");

    // While the flag is set, later bad doorbells leave the record and raise nothing
    void'(env.pcie.mmio_write(f, 'h1000 + 8 * 2, 64'd3, 1));
    expect_event(f, EV_BAD_DOORBELL, BADDB_NO_QUEUE, 3000);
    void'(env.pcie.mmio_write(f, 'h1000 + 8 * 1, 64'd50, 1));
    void'(env.pcie.mmio_write(f, 'h1004 + 8 * 1, 64'd99, 1));
    cycles(600);
    tb_check(events_of(f, EV_BAD_DOORBELL) == 0, "bad doorbell event raised with the flag set");
    apb_expect(fn_reg(f, 'h28), {16'd2, 16'd3}, "BADDB_VALUE kept while the flag is set");
    env.be.apb_write(fn_reg(f, 'h2c), 32'h1);

    // Deleted queues
    host.create_cq(f, 2, 8, 2, 0);
    host.create_sq(f, 2, 8, 2);
    host.delete_sq(f, 2);
    bad_db(f, 0, 2, 1, BADDB_NO_QUEUE, "SQ deleted");
    host.delete_cq(f, 2);
    bad_db(f, 1, 2, 1, BADDB_NO_QUEUE, "CQ deleted");

    // A function that is not enabled keeps no record
    void'(env.pcie.mmio_write(idle, 'h1000 + 8 * 1, 64'd1, 1));
    cycles(600);
    apb_expect(fn_reg(idle, 'h2c), 32'h0, "BADDB_STATUS of a disabled function");
    tb_check(events_of(idle, EV_BAD_DOORBELL) == 0, "bad doorbell event from a disabled function");

    // The queue still works and the dropped doorbells left no trace
    fork_stream(f, 1, 24, 4, 2, 1, 16);
    wait_streams(1, 400000);
    env.drain(20000, "bad_doorbell");
    env.be.apb_read(fn_reg(f, 'h2c), v);
    tb_check(v[0] == 0 && v[8] == 0, $sformatf("BADDB_STATUS 0x%08h after valid traffic", v));
  endtask

  // AXI and PCIe completion errors, a late completion under tag pressure and PRP offset rules
  task t_err_data();
    int f = 1;
    int axi_codes[4] = '{1, 2, 3, 4};
    int cpl_codes[6] = '{CPL_FAULT_UR, CPL_FAULT_CA, CPL_FAULT_POISON, CPL_FAULT_RID,
                         CPL_FAULT_COUNT, CPL_FAULT_LATE};
    host_cmd c;
    bit [63:0] prp2;

    env.fw_setup();
    env.be.apb_write('h0010, 32'd4000);
    env.be.apb_write('h0014, 32'd200_000);
    env.pcie.late_delay = 12000;
    setup_fn(0, 2);
    setup_fn(f, 1);
    setup_fn(2, 1);
    rm.allow_errors(f, 1);

    // Writes from other functions keep the data tags busy
    fork_stream(0, 1, 60, 8, 1, 64, 128);
    fork_stream(0, 2, 80, 8, 2, 1, 64);
    fork_stream(2, 1, 60, 8, 1, 32, 128);

    foreach (axi_codes[i]) begin
      c = host.io_cmd(f, 1, axi_codes[i] <= 2, rng.range(0, 1 << 20), 16);
      c.axi_fault = axi_codes[i];
      expect_fault(c, ST_DATA_XFER_ERROR);
      host.submit(c);
      expect_status(c, ST_DATA_XFER_ERROR, $sformatf("AXI fault %0d", axi_codes[i]));
      clean_cmd(f, 1, "after an AXI fault");
    end

    foreach (cpl_codes[i]) begin
      c = host.io_cmd(f, 1, 0, rng.range(0, 1 << 20), 16);
      env.pcie.fault_page[dma_guard::key(f, c.pages[0] >> 12)] = cpl_codes[i];
      expect_fault(c, ST_DATA_XFER_ERROR);
      host.submit(c);
      expect_status(c, ST_DATA_XFER_ERROR, $sformatf("completion fault %0d", cpl_codes[i]));
      tb_check(!env.pcie.fault_page.exists(dma_guard::key(f, c.pages[0] >> 12)),
               "faulty completion never used");
      clean_cmd(f, 1, "after a completion fault");
    end

    // The late completion arrives while the other functions cycle through the data tags
    begin
      longint unsigned reads = env.pcie.data_mrd_count;
      cycles(env.pcie.late_delay - 4000);
      reads = env.pcie.data_mrd_count - reads;
      tb_info($sformatf("err_data: %0d data reads while the late completion was outstanding",
                        reads));
      tb_check(reads >= 2 * DATA_TAG_NUM, "too few data reads to press on the quarantined tag");
      cycles(500);
    end
    clean_cmd(f, 1, "after the late completion");

    // PRP1 not dword aligned
    c = host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), 8, 2);
    expect_fault(c, ST_INVALID_PRP_OFFSET);
    host.submit(c);
    expect_status(c, ST_INVALID_PRP_OFFSET, "PRP1 offset 2");

    // PRP1 offset 2 on 8 KiB from a page start, so PRP2 becomes a list pointer
    c = host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), 16);
    misalign_prp1(c, 2);
    expect_fault(c, ST_INVALID_PRP_OFFSET);
    host.submit(c);
    expect_status(c, ST_INVALID_PRP_OFFSET, "PRP1 offset 2 with PRP2 read as a list");

    // PRP2 as a data pointer with an offset
    c = host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), 16);
    c.sqe[8*32+:64] = c.sqe[8*32+:64] + 64'h100;
    expect_fault(c, ST_INVALID_PRP_OFFSET);
    host.submit(c);
    expect_status(c, ST_INVALID_PRP_OFFSET, "PRP2 data pointer at offset 100h");

    // A list entry with an offset
    c = host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), 24);
    prp2 = c.sqe[8*32+:64];
    host.wr32(f, prp2 + 8, c.pages[2][31:0] + 32'h200);
    expect_fault(c, ST_INVALID_PRP_OFFSET);
    host.submit(c);
    expect_status(c, ST_INVALID_PRP_OFFSET, "list entry at offset 200h");

    // A list pointer that is not qword aligned
    c = host.io_cmd(f, 1, 0, rng.range(0, 1 << 20), 24);
    c.sqe[8*32+:64] = c.sqe[8*32+:64] + 64'h4;
    expect_fault(c, ST_INVALID_PRP_OFFSET);
    host.submit(c);
    expect_status(c, ST_INVALID_PRP_OFFSET, "list pointer at offset 4");

    // A list read that completes with UR
    c = host.io_cmd(f, 1, 0, rng.range(0, 1 << 20), 24);
    env.pcie.fault_page[dma_guard::key(f, c.sqe[8*32+:64] >> 12)] = CPL_FAULT_UR;
    expect_fault(c, ST_DATA_XFER_ERROR);
    host.submit(c);
    expect_status(c, ST_DATA_XFER_ERROR, "list read with UR");
    clean_cmd(f, 1, "after the PRP faults");

    wait_csts(f, 32'hf, 32'h1, 1000, "after data faults");
    tb_check(events_of(f, EV_FATAL) == 0, "data fault raised EV_FATAL");
    halted[0] = 1;
    halted[2] = 1;
    wait_streams(3, 3000000);
    halted.delete();
    env.drain(100000, "err_data");
  endtask

  // Failed and denied translations for data, PRP list, SQE and CQE addresses
  task t_err_ats();
    int f = (TB_NUM_FUNC > 3) ? 3 : 1;
    host_cmd c;
    longint unsigned page;

    env.fw_setup();
    env.mmu.offset[f] = 64'h0000_0300_0000_0000;
    @(negedge vif.clk);
    vif.fn_ats_en[f] = 1'b1;
    setup_fn(0, 1);
    setup_fn(f, 1);
    rm.allow_errors(f, 1);
    fork_stream(0, 1, 80, 8, 2, 1, 64);

    c = host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), 16);
    env.mmu.failing[dma_guard::key(f, c.pages[0] >> 12)] = 1;
    expect_fault(c, ST_DATA_XFER_ERROR);
    host.submit(c);
    expect_status(c, ST_DATA_XFER_ERROR, "data page translation failed");
    clean_cmd(f, 1, "after a failed translation");

    c = host.io_cmd(f, 1, 0, rng.range(0, 1 << 20), 16);
    env.mmu.denied[dma_guard::key(f, c.pages[1] >> 12)] = 1;
    expect_fault(c, ST_DATA_XFER_ERROR);
    host.submit(c);
    expect_status(c, ST_DATA_XFER_ERROR, "data page translation denied");
    clean_cmd(f, 1, "after a denied translation");

    c = host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), 8);
    env.mmu.read_only[dma_guard::key(f, c.pages[0] >> 12)] = 1;
    expect_fault(c, ST_DATA_XFER_ERROR);
    host.submit(c);
    expect_status(c, ST_DATA_XFER_ERROR, "host write to a read-only page");

    c = host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), 24);
    env.mmu.failing[dma_guard::key(f, c.sqe[8*32+:64] >> 12)] = 1;
    expect_fault(c, ST_DATA_XFER_ERROR);
    host.submit(c);
    expect_status(c, ST_DATA_XFER_ERROR, "list page translation failed");

    c = host.io_cmd(f, 1, 0, rng.range(0, 1 << 20), 24);
    env.mmu.denied[dma_guard::key(f, c.sqe[8*32+:64] >> 12)] = 1;
    expect_fault(c, ST_DATA_XFER_ERROR);
    host.submit(c);
    expect_status(c, ST_DATA_XFER_ERROR, "list page translation denied");
    clean_cmd(f, 1, "after the list translation faults");
    wait_csts(f, 32'hf, 32'h1, 1000, "after data translation faults");

    // SQ and CQ page translations that fail or are denied are fatal for the function
    for (int denied = 0; denied < 2; denied++) begin
      host.create_cq(f, 2, 16, 2, 0);
      host.create_sq(f, 2, 16, 2);
      page = host.fns[f].sqs[2].base >> 12;
      if (denied) env.mmu.denied[dma_guard::key(f, page)] = 1;
      else env.mmu.failing[dma_guard::key(f, page)] = 1;
      host.submit(host.flush_cmd(f, 2));
      wait_csts(f, 32'h2, 32'h2, 20000, "SQ page translation fault");
      expect_event(f, EV_FATAL, 32'h40, 5000);
      cc_reset(f);
      setup_fn(f, 1);

      host.create_cq(f, 3, 16, 3, 0);
      page = host.fns[f].cqs[3].base >> 12;
      if (denied) env.mmu.denied[dma_guard::key(f, page)] = 1;
      else env.mmu.failing[dma_guard::key(f, page)] = 1;
      host.create_sq(f, 3, 16, 3);
      host.submit(host.flush_cmd(f, 3));
      wait_csts(f, 32'h2, 32'h2, 20000, "CQ page translation fault");
      expect_event(f, EV_FATAL, 32'h80, 5000);
      cc_reset(f);
      setup_fn(f, 1);
    end

    // The function comes back clean, one command at a time so no CQE overtakes another
    fork_stream(f, 1, 16, 1, 2, 1, 32);
    wait_streams(2, 2000000);
    env.drain(100000, "err_ats");
  endtask

  // Bus mastering cleared on a running function: fatal for it, the others unaffected
  task t_err_bme();
    int f = (TB_NUM_FUNC > 4) ? 4 : 1;
    int other = (TB_NUM_FUNC > 5) ? 5 : 2;
    env.fw_setup();
    env.pcie.bme_check = 1;
    knobs.be_latency = 200;
    setup_fn(0, 1);
    setup_fn(f, 2);
    setup_fn(other, 1);
    fork_stream(0, 1, 80, 8, 2, 1, 64);
    fork_stream(other, 1, 80, 8, 2, 1, 64);
    fork_stream(f, 1, 200, 8, 2, 1, 64);
    fork_stream(f, 2, 200, 8, 0, 8, 64);
    cycles(int'(rng.range(3000, 6000)));

    halted[f] = 1;
    @(negedge vif.clk);
    vif.fn_bme[f] = 1'b0;
    wait_csts(f, 32'h2, 32'h2, 20000, "bus master cleared");
    expect_event(f, EV_FATAL, 32'h20, 5000);
    tb_check(events_of(0, EV_FATAL) == 0 && events_of(other, EV_FATAL) == 0,
             "another function reported a fatal error");
    cycles(2000);
    cc_reset(f);

    @(negedge vif.clk);
    vif.fn_bme[f] = 1'b1;
    halted.delete(f);
    setup_fn(f, 1);
    fork_stream(f, 1, 16, 4, 2, 1, 32);
    wait_streams(5, 2000000);
    env.drain(100000, "err_bme");
    wait_csts(0, 32'hf, 32'h1, 1000, "f0 after another function's fatal error");
    wait_csts(other, 32'hf, 32'h1, 1000, "neighbour after another function's fatal error");
  endtask

  // List shapes of prp_err_list_stop. A flat list of 150 entries starts a page, so its blocks are
  // qwords 0 to 63, 64 to 127 and 128 to 149. A chained list starts 48 qwords before the end of
  // its first page (47 entries and the pointer), so its blocks are qwords 0 to 47, then 48 to
  // 111 and 112 to 147 in the next page.
  localparam int FLAT_ENTRIES = 150;
  localparam int CHAIN_FIRST = 48;
  localparam int CHAIN_ENTRIES = 147;
  localparam int LIST_BLOCK = 64;
  localparam int LIST_SLOW = 3000;

  function prp_list_case list_case(int f, string what, bit chained, bit [STATUS_W-1:0] status);
    prp_list_case k = new();
    int page = 4096 << host.fns[f].mps;
    int list_off = chained ? page - 8 * CHAIN_FIRST : 0;
    int entries = chained ? CHAIN_ENTRIES : FLAT_ENTRIES;
    bit [63:0] prp2;
    k.cmd = host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), (entries + 1) * page / knobs.lba_size, 0,
                        list_off);
    prp2 = k.cmd.sqe[8*32+:64];
    k.what = $sformatf("%s, %s list", what, chained ? string'("chained") : string'("flat"));
    k.func = f;
    k.status = status;
    k.start.push_back(prp2);
    k.len.push_back((page - list_off) / 8);
    k.first.push_back(0);
    if (chained) begin
      longint unsigned link = prp2 + longint'(page - list_off) - 8;
      k.start.push_back({host.rd32(f, link + 4), host.rd32(f, link)});
      k.len.push_back(page / 8);
      k.first.push_back(CHAIN_FIRST);
    end
    expect_fault(k.cmd, status);
    return k;
  endfunction

  // Data entry at a walk position moved off its memory page by delta
  function void bad_entry(prp_list_case k, int pos, bit [31:0] delta);
    longint unsigned a = k.addr_of(pos);
    host.wr32(k.func, a, host.rd32(k.func, a) + delta);
  endfunction

  function longint unsigned req_iova(tx_req_t r);
    return r.at ? env.mmu.to_iova(r.func, r.addr) : r.addr;
  endfunction

  function bit is_list_read(tx_req_t r);
    return !r.write && r.tag >= PRP_TAG_BASE && r.tag < DATA_TAG_BASE;
  endfunction

  // Every list read on TX belongs to one of the commands, starts no later than the cycle in which
  // the command's failed transfer was answered, and stays below the command's limit
  function void check_list_reads(prp_list_case cases[$]);
    foreach (cases[j]) begin
      cases[j].reads = 0;
      cases[j].last_pos = -1;
    end
    foreach (env.pcie.req_log[i]) begin
      tx_req_t r = env.pcie.req_log[i];
      longint unsigned iova;
      bit found = 0;
      if (!is_list_read(r)) continue;
      iova = req_iova(r);
      foreach (cases[j]) begin
        prp_list_case k = cases[j];
        int pos = (k.func == r.func) ? k.pos_of(iova) : -1;
        if (pos < 0) continue;
        found = 1;
        k.reads++;
        if (pos > k.last_pos) k.last_pos = pos;
        tb_check(k.cmd.xfer_err_cycle >= 0 && r.offer_cycle <= k.cmd.xfer_err_cycle, $sformatf(
                 "%s: list read of qword %0d offered at cycle %0d, after the failed transfer's XFER_DONE at %0d",
                 k.what, pos, r.offer_cycle, k.cmd.xfer_err_cycle));
        tb_check(pos < k.limit, $sformatf(
                 "%s: list read of qword %0d offered at cycle %0d, past the block after the error (limit qword %0d)",
                 k.what, pos, r.offer_cycle, k.limit));
      end
      tb_check(found, $sformatf("f%0d list read at 0x%0h (tag %0d) in no list of the test's commands",
                                r.func, iova, r.tag));
    end
  endfunction

  function bit list_read_seen(prp_list_case k);
    foreach (env.pcie.req_log[i])
      if (is_list_read(env.pcie.req_log[i]) && env.pcie.req_log[i].func == k.func &&
          k.pos_of(req_iova(env.pcie.req_log[i])) >= 0)
        return 1;
    return 0;
  endfunction

  // One command at a time. A fault on a list read that shares the page of the first block is put
  // there once the first block has been read, so that it lands on the next block's read.
  task run_list_case(prp_list_case k, ref prp_list_case done[$]);
    longint unsigned fault_key = 0;
    longint unsigned start = cyc;
    tb_info($sformatf("prp_err_list_stop: %s", k.what));
    if (k.fault_pos >= 0) fault_key = dma_guard::key(k.func, k.addr_of(k.fault_pos) >> 12);
    if (k.fault_pos >= 0 && (k.addr_of(k.fault_pos) >> 12) != (k.start[0] >> 12))
      env.pcie.fault_page[fault_key] = k.fault;
    host.submit(k.cmd);
    if (k.fault_pos >= 0 && (k.addr_of(k.fault_pos) >> 12) == (k.start[0] >> 12)) begin
      while (!list_read_seen(k)) begin
        cycles(1);
        if (cyc - start > 100000) tb_fail($sformatf("%s: first list read not seen", k.what));
      end
      env.pcie.fault_page[fault_key] = k.fault;
    end
    expect_status(k.cmd, k.status, k.what);
    cycles(LIST_SLOW + 1000);
    if (k.fault_pos >= 0)
      tb_check(!env.pcie.fault_page.exists(fault_key), $sformatf(
               "%s: the list read of qword %0d, due when half the block before it was used, was never sent",
               k.what, k.fault_pos));
    env.pcie.fault_page.delete(fault_key);
    done.push_back(k);
    check_list_reads(done);
    tb_info($sformatf("prp_err_list_stop: %s: %0d list reads up to qword %0d, limit %0d, XFER_DONE at %0d",
                      k.what, k.reads, k.last_pos, k.limit, k.cmd.xfer_err_cycle));
  endtask

  // Poisoned data completions at the reset READ_TIMEOUT, while another function moves data from
  // the host. Each poisoned read must fail its command within a few host round trips, and the
  // other function's reads must not wait for it.
  task t_err_poison();
    int f = 1;
    int other = 2;
    int bound = 4 * int'(knobs.host_rt) + 2000;
    env.fw_setup();
    setup_fn(f, 1);
    setup_fn(other, 1);
    rm.allow_errors(f, 1);
    fork_stream(other, 1, 64, 8, 1, 8, 32);
    cycles(1500);

    for (int i = 0; i < 4; i++) begin
      host_cmd c = host.io_cmd(f, 1, 0, rng.range(0, 1 << 20), int'(rng.range(1, 16)));
      longint unsigned start;
      longint unsigned taken;
      env.pcie.fault_page[dma_guard::key(f, c.pages[0] >> 12)] = CPL_FAULT_POISON;
      expect_fault(c, ST_DATA_XFER_ERROR);
      start = cyc;
      host.submit(c);
      expect_status(c, ST_DATA_XFER_ERROR, "poisoned completion");
      taken = cyc - start;
      tb_info($sformatf("err_poison: command %0d of %0d blocks failed %0d cycles after submission",
                        i, c.total / 512, taken));
      tb_check(!env.pcie.fault_page.exists(dma_guard::key(f, c.pages[0] >> 12)),
               "poisoned completion never sent");
      tb_check(taken <= bound, $sformatf(
               "err_poison: poisoned read failed its command %0d cycles after submission, bound %0d",
               taken, bound));
      clean_cmd(f, 1, "after a poisoned completion");
    end

    wait_streams(1, 60000);
    env.drain(20000, "err_poison");
  endtask

  // Each PRP error of the walk ends a command while its next list read is outstanding or about to
  // issue, on a flat list and on a chained one, and no list read of the command may follow
  task t_prp_err_list_stop();
    int plain = 1;
    int large_page = 2;
    int translated = 3;
    prp_list_case k;
    prp_list_case done[$];

    env.fw_setup();
    knobs.lba_size = 512;
    knobs.be_xfer_chunk = 0;
    host.fill_reads = 0;
    env.pcie.late_delay = LIST_SLOW;
    env.pcie.log_requests = 1;
    env.mmu.offset[translated] = 64'h0000_0300_0000_0000;
    @(negedge vif.clk);
    vif.fn_ats_en[translated] = 1'b1;
    setup_fn(plain, 1);
    setup_fn(large_page, 1, 64, 64, 1);
    setup_fn(translated, 1);
    rm.allow_errors(plain, 1);
    rm.allow_errors(large_page, 1);
    rm.allow_errors(translated, 1);

    for (int chained = 0; chained < 2; chained++) begin
      int half = chained ? CHAIN_FIRST / 2 : LIST_BLOCK / 2;
      int next_block = chained ? CHAIN_FIRST : LIST_BLOCK;
      int after_next = next_block + LIST_BLOCK;

      // PRP1 off dword alignment stops the walk before the first entry, when only the first
      // block may have been asked for
      k = list_case(plain, "PRP1 at offset 2", chained, ST_INVALID_PRP_OFFSET);
      k.cmd.sqe[6*32+:64] = k.cmd.sqe[6*32+:64] + 64'h2;
      k.limit = next_block;
      run_list_case(k, done);

      // PRP2 off qword alignment reads nothing. In a chained list the pointer in the last qword
      // of the first page is off its page instead, as the walk is about to read the next page.
      k = list_case(plain, chained ? string'("list pointer at offset 100h") :
                    string'("PRP2 at offset 4"), chained, ST_INVALID_PRP_OFFSET);
      if (chained) begin
        bad_entry(k, CHAIN_FIRST - 1, 32'h100);
        k.limit = CHAIN_FIRST;
      end else begin
        k.cmd.sqe[8*32+:64] = k.cmd.sqe[8*32+:64] + 64'h4;
        k.limit = 0;
      end
      run_list_case(k, done);

      // An entry past the half of its block at offset 4 KiB inside an 8 KiB page, with the next
      // block's read slowed
      k = list_case(large_page, "entry at offset 1000h of an 8 KiB page", chained, ST_INVALID_PRP_OFFSET);
      bad_entry(k, half + 2, 32'h1000);
      k.fault_pos = next_block;
      k.fault = CPL_FAULT_LATE;
      k.limit = after_next;
      run_list_case(k, done);

      // A data page past the half of its block fails translation, with the next block's read slowed
      k = list_case(translated, "data page translation failed", chained, ST_DATA_XFER_ERROR);
      env.mmu.failing[dma_guard::key(translated, k.cmd.pages[half+3] >> 12)] = 1;
      k.fault_pos = next_block;
      k.fault = CPL_FAULT_LATE;
      k.limit = after_next;
      run_list_case(k, done);

      // The next block's read itself completes with UR
      k = list_case(plain, "next list read completed with UR", chained, ST_DATA_XFER_ERROR);
      k.fault_pos = next_block;
      k.fault = CPL_FAULT_UR;
      k.limit = after_next;
      run_list_case(k, done);
    end

    // No list read came later either, and every function still works
    cycles(2000);
    check_list_reads(done);
    clean_cmd(plain, 1, "after the list faults");
    clean_cmd(large_page, 1, "after the list faults");
    clean_cmd(translated, 1, "after the list faults");
    env.pcie.log_requests = 0;
    env.drain(100000, "prp_err_list_stop");
  endtask

  // A CSTS read taken this many cycles or more after the last beat of a CC.SHN write returns SHST
  // 01b. The read in the cycle right after the write may still return the old value.
  localparam int SHST_BUSY_CYCLES = 2;
  localparam int SHST_READS = 12;

  // CC write with CC.SHN set, then SHST_READS CSTS reads back to back behind it. They go ahead of
  // completions on RX, so only a TLP already under way can come between them.
  task shst_poll(int f, bit abrupt, string what);
    tlp_t write;
    tlp_t reads[SHST_READS];
    int tags[SHST_READS];
    int first_busy = -1;
    bit done_seen = 0;

    for (int i = 0; i < SHST_READS; i++) begin
      tags[i] = -1;
      while (tags[i] < 0) begin
        for (int t = 0; t < 16; t++) if (!env.pcie.mmio_busy[t] && tags[i] < 0) tags[i] = t;
        if (tags[i] < 0) cycles(1);
      end
      env.pcie.mmio_busy[tags[i]] = 1;
      env.pcie.mmio_done[tags[i]] = 0;
    end
    @(negedge vif.clk);
    write = env.pcie.mmio_write(f, 32'h14, {32'h0, abrupt ? 32'h0046_8001 : 32'h0046_4001}, 1);
    void'(env.pcie.rx_q.pop_back());
    env.pcie.rx_first.push_back(write);
    for (int i = 0; i < SHST_READS; i++) begin
      int t = tags[i];
      env.pcie.mmio_func[t] = f;
      env.pcie.mmio_off[t] = 32'h1c;
      env.pcie.mmio_ndw[t] = 1;
      reads[i] = env.pcie.mk_mem(0, f, env.pcie.bar_base(f) + 32'h1c, 1, 4'hf, 4'h0, 8'(t));
      env.pcie.rx_first.push_back(reads[i]);
    end

    for (int i = 0; i < SHST_READS; i++) begin
      longint unsigned start = cyc;
      int t = tags[i];
      bit [31:0] v;
      longint after;
      while (!env.pcie.mmio_done[t]) begin
        cycles(1);
        if (cyc - start > 20000) tb_fail($sformatf("%s: CSTS read %0d got no completion", what, i));
      end
      v = env.pcie.mmio_data[t][31:0];
      tb_check(env.pcie.mmio_status[t] == CPL_SC, $sformatf("%s: CSTS read %0d status %0d", what, i,
                                                             env.pcie.mmio_status[t]));
      env.pcie.mmio_busy[t] = 0;
      after = reads[i].accept_cycle - write.last_cycle;
      tb_info($sformatf("%s: CSTS read taken %0d cycles after the CC write returns 0x%0h", what,
                        after, v));
      tb_check(after >= 1, $sformatf("%s: CSTS read %0d taken before the CC write ended", what, i));
      if (v[3:2] == 2'b01 && first_busy < 0) first_busy = int'(after);
      if (v[3:2] == 2'b10) done_seen = 1;
      if (after >= SHST_BUSY_CYCLES)
        tb_check(v[3:2] == 2'b01 || (done_seen && v[3:2] == 2'b10), $sformatf(
                 "%s: CSTS 0x%0h read %0d cycles after the CC.SHN write, SHST must be 01b from %0d",
                 what, v, after, SHST_BUSY_CYCLES));
      else
        tb_check(v[3:2] == 2'b00 || v[3:2] == 2'b01, $sformatf(
                 "%s: CSTS 0x%0h read %0d cycles after the CC.SHN write", what, v, after));
    end
    tb_check(reads[0].accept_cycle - write.last_cycle <= SHST_BUSY_CYCLES, $sformatf(
             "%s: the first CSTS read was taken %0d cycles after the write, too late to test the bound",
             what, reads[0].accept_cycle - write.last_cycle));
    tb_info($sformatf("%s: SHST first read 01b %0d cycles after the CC write (bound %0d)", what,
                      first_busy, SHST_BUSY_CYCLES));
  endtask

  // Shutdown of f, then CC.EN cleared once SHST reads 10b
  task shst_case(int f, bit abrupt, string what);
    bit [31:0] info;
    halted[f] = 1;
    shst_poll(f, abrupt, what);
    wait_csts(f, 32'hc, 32'h8, 400000, what);
    if (!abrupt) take_event(f, EV_SHUTDOWN, 4000, info);
    cc_reset(f);
    halted.delete(f);
  endtask

  // CSTS polled from the cycle after a CC.SHN write, on an idle function and on one with
  // commands in flight, some held in the back end, while other functions keep RX busy
  task t_shst_time(bit abrupt);
    int idle = 6;
    int busy = 8;
    string kind = abrupt ? "abrupt shutdown" : "normal shutdown";
    env.fw_setup();
    setup_fn(0, 1);
    setup_fn(2, 1);
    setup_fn(idle, 1);
    setup_fn(busy, 2);
    fork_stream(0, 1, 300, 8, 2, 1, 64);
    fork_stream(2, 1, 300, 8, 0, 8, 32);
    cycles(2000);
    shst_case(idle, abrupt, $sformatf("%s of idle f%0d", kind, idle));

    for (int i = 0; i < 24; i++) begin
      host_cmd c = host.io_cmd(busy, 1 + i % 2, rng.chance(50), rng.range(0, 1 << 20),
                               int'(rng.range(1, 64)));
      if (i < 8) c.be_hold = 3000;
      host.submit(c);
    end
    cycles(int'(rng.range(1500, 2500)));
    begin
      int inflight = 0;
      foreach (host.outstanding[key])
        if (host.outstanding[key].func == busy && host.outstanding[key].dispatched) inflight++;
      tb_info($sformatf("f%0d: %0d commands in the back end at the CC.SHN write", busy, inflight));
      tb_check(inflight > 0, $sformatf("f%0d had no command in flight for its %s", busy, kind));
    end
    shst_case(busy, abrupt, $sformatf("%s of f%0d in mid-traffic", kind, busy));

    wait_streams(2, 2000000);
    env.drain(100000, "shst_time");
  endtask

  // PRP1 moved off dword alignment after the PRPs were built. The walk decides the meaning of
  // PRP2 from PRP1's offset and the total, so when the data no longer ends within the next page
  // PRP2 becomes a list pointer, and the block may read that list before it stops on PRP1.
  function void misalign_prp1(host_cmd c, int delta);
    longint unsigned prp2 = c.sqe[8*32+:64];
    c.sqe[6*32+:64] = c.sqe[6*32+:64] + 64'(delta);
    if (c.pages.size() == 2 && c.off1 + delta + c.total > 2 * c.page_size) begin
      env.guard.allow(c.func, prp2, c.page_size - (prp2 % c.page_size), c.owner, 1, 0);
      tb_info($sformatf("f%0d sq%0d cid %0d: PRP1 offset %0d turns PRP2 0x%0h into a list pointer",
                        c.func, c.sqid, c.cid, c.off1 + delta, prp2));
    end
  endfunction

  // Random traffic of one function, with faults on some commands of a faulty function
  task random_stream(int f, int sqid, int count, int qd, bit faulty);
    host_cmd inflight[$];
    for (int i = 0; i < count; i++) begin
      host_cmd c;
      int kind = int'(rng.range(0, 9));
      int blocks = rng.chance(85) ? int'(rng.range(1, 16)) : int'(rng.range(17, 72));
      int off1 = rng.chance(50) ? int'(rng.range(0, 1023)) * 4 : 0;
      int list_off = rng.chance(50) ? int'(rng.range(0, 511)) * 8 : 0;
      while (inflight.size() >= qd && !halted.exists(f)) begin
        for (int j = inflight.size() - 1; j >= 0; j--) if (inflight[j].done) inflight.delete(j);
        if (inflight.size() >= qd) @(posedge vif.clk);
      end
      if (halted.exists(f)) break;
      if (kind == 0) begin
        c = host.flush_cmd(f, sqid);
      end else begin
        bit to_host = kind <= 5;
        c = host.io_cmd(f, sqid, to_host, rng.range(0, 1 << 20), blocks, off1, list_off,
                        rng.chance(20));
        if (faulty && rng.chance(20)) begin
          int fault = int'(rng.range(0, 2));
          if (fault == 0) begin
            c.axi_fault = to_host ? int'(rng.range(1, 2)) : int'(rng.range(3, 4));
            expect_fault(c, ST_DATA_XFER_ERROR);
          end else if (fault == 1 && !to_host) begin
            env.pcie.fault_page[dma_guard::key(f, c.pages[0] >> 12)] = int'(rng.range(
                CPL_FAULT_UR, CPL_FAULT_COUNT));
            expect_fault(c, ST_DATA_XFER_ERROR);
          end else begin
            misalign_prp1(c, 2);
            expect_fault(c, ST_INVALID_PRP_OFFSET);
          end
        end
      end
      if (faulty) c.fixed_status = 1;
      if (c.exp_status != ST_SUCCESS) faults_injected++;
      host.submit(c);
      inflight.push_back(c);
    end
    if (!streams_submitted.exists(f)) streams_submitted[f] = 0;
    streams_submitted[f]++;
    foreach (inflight[j]) host.wait_done(inflight[j], 1000000);
    streams_done++;
  endtask

  // Setup, traffic and for some functions a reset in mid-traffic and a second round
  task random_function(int f, bit faulty, int reset_kind);
    int nq = int'(rng.range(1, 2));
    int sq_entries = (rng.range(0, 3) == 0) ? 2 : int'(rng.range(4, 64));
    int cq_entries = (rng.range(0, 3) == 0) ? 2 : int'(rng.range(4, 64));
    int count = int'(rng.range(4, 8));
    int qd = int'(rng.range(1, 8));
    // A translated function keeps one command per SQ, so none of its CQEs can overtake another
    if (vif.fn_ats_en[f]) qd = 1;
    cycles(int'(rng.range(0, 2000)));
    setup_fn(f, nq, sq_entries, cq_entries);
    if (faulty) rm.allow_errors(f, 1);
    fork
      begin
        for (int q = 1; q <= nq; q++)
          fork
            automatic int sq = q;
            random_stream(f, sq, count, qd, faulty);
          join_none
        wait fork;
      end
      if (reset_kind != RESET_NONE) begin
        while (!streams_submitted.exists(f) || streams_submitted[f] < nq) cycles(1);
        cycles(int'(rng.range(0, 200)));
        halted[f] = 1;
        case (reset_kind)
          RESET_FLR: flr_reset(f);
          RESET_CC: cc_reset(f);
          RESET_SHN_NORMAL: shutdown_normal_reset(f);
          default: shutdown_abrupt_reset(f);
        endcase
      end
    join
    if (reset_kind == RESET_NONE) return;
    halted.delete(f);
    streams_submitted.delete(f);
    setup_fn(f, 1, sq_entries, cq_entries);
    random_stream(f, 1, count, qd, 0);
  endtask

  // CC.EN cleared 0 to 23 cycles behind an SQ tail doorbell, so the fetch that the doorbell
  // starts is granted just before the reset begins and its MRd can leave after the ABORT
  task t_cc_clear_doorbell();
    int f = 1;
    env.fw_setup();
    for (int gap = 0; gap < 24; gap++) begin
      host_cmd c;
      longint unsigned start;
      bit [31:0] v;
      setup_fn(f, 1, 16, 16);
      for (int i = 0; i < 3; i++) host.submit(host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), 8));
      cycles(int'(rng.range(0, 300)));
      host.submit(host.flush_cmd(f, 1));
      cycles(gap);
      host.reg_write32(f, 32'h14, 32'h0046_0000);
      start = cyc;
      forever begin
        host.reg_read32(f, 32'h1c, v);
        if (v[3:0] == 0) break;
        if (cyc - start > 30000)
          tb_fail($sformatf("f%0d CSTS 0x%08h 30000 cycles after CC.EN cleared %0d cycles behind a doorbell",
                            f, v, gap));
        cycles(20);
      end
      tb_info($sformatf("cc_clear_doorbell: gap %0d, reset done in %0d cycles", gap, cyc - start));
      host.forget_fn(f);
    end
    env.drain(20000, "cc_clear_doorbell");
  endtask

  // All functions with mixed commands, random latencies and backpressure, faults and resets
  task t_random_err();
    int resets = 0;
    int kind_count[RESET_KINDS] = '{default: 0};
    int next_kind = int'(rng.range(0, RESET_KINDS - 1));
    knobs.host_rt = int'(rng.range(100, 700));
    knobs.host_rt_jitter = int'(rng.range(0, 80));
    knobs.cpl_max_bytes = 64 << rng.range(0, 2);
    knobs.be_latency = int'(rng.range(4, 120));
    knobs.be_xfer_chunk = (rng.range(0, 2) == 0) ? 0 : 1024 << rng.range(0, 3);
    knobs.axi_latency = int'(rng.range(2, 24));
    knobs.ats_latency = int'(rng.range(20, 120));
    knobs.tx_stall_pct = int'(rng.range(0, 30));
    knobs.rx_gap_pct = int'(rng.range(0, 20));
    knobs.be_cmd_stall_pct = int'(rng.range(0, 30));
    knobs.be_rsp_gap_pct = int'(rng.range(0, 30));
    knobs.axi_stall_pct = int'(rng.range(0, 30));
    knobs.ats_req_stall_pct = int'(rng.range(0, 30));
    knobs.ats_cpl_stall_pct = int'(rng.range(0, 30));
    tb_info($sformatf(
            "random_err: host_rt %0d cpl %0d B, be_latency %0d chunk %0d, stalls tx %0d rx %0d be %0d/%0d axi %0d",
            knobs.host_rt, knobs.cpl_max_bytes, knobs.be_latency, knobs.be_xfer_chunk,
            knobs.tx_stall_pct, knobs.rx_gap_pct, knobs.be_cmd_stall_pct, knobs.be_rsp_gap_pct,
            knobs.axi_stall_pct));
    // Reads of one SQ may leave in any order, which the reference model checks
    host.strict_fetch = 0;
    env.fw_setup();
    env.be.apb_write('h0010, 32'd20000);
    @(negedge vif.clk);
    for (int f = 0; f < TB_NUM_FUNC; f++) begin
      vif.fn_mps[f] = 3'(rng.range(0, 2));
      vif.fn_mrrs[f] = 3'(rng.range(0, 3));
      if (f % 8 == 7) begin
        env.mmu.offset[f] = 64'h0000_0400_0000_0000 + (longint'(f) << 36);
        vif.fn_ats_en[f] = 1'b1;
      end
    end
    // Reset kinds take turns, so four or more resets include both shutdowns
    for (int f = 0; f < TB_NUM_FUNC; f++) begin
      bit faulty = (f % 4 == 1);
      bit do_reset = (f > 0) && (rng.chance(10) || f == TB_NUM_FUNC - 2 || f % 16 == 14);
      int kind = RESET_NONE;
      if (do_reset) begin
        kind = next_kind;
        next_kind = (next_kind + 1) % RESET_KINDS;
        kind_count[kind]++;
        resets++;
      end
      fork
        automatic int fn = f;
        automatic bit fa = faulty;
        automatic int re = kind;
        random_function(fn, fa, re);
      join_none
    end
    wait fork;
    env.drain(200000, "random_err");
    tb_info($sformatf(
            "random_err: %0d functions, %0d resets, %0d faulty commands, %0d faulty completions used",
            TB_NUM_FUNC, resets, faults_injected, env.pcie.fault_reads));
    tb_info($sformatf(
            "random_err: resets by FLR %0d, CC.EN cleared %0d, normal shutdown %0d, abrupt shutdown %0d",
            kind_count[RESET_FLR], kind_count[RESET_CC], kind_count[RESET_SHN_NORMAL],
            kind_count[RESET_SHN_ABRUPT]));
    tb_check(faults_injected > 0, "no fault injected");
    env.report();
  endtask
endclass
