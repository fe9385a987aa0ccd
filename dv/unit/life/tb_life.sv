// Controller lifecycle unit testbench
`define WAIT_FOR(cond, limit, msg) \
  begin \
    int unsigned waited__; \
    waited__ = 0; \
    while (!(cond)) begin \
      @(negedge clk); \
      waited__++; \
      if (waited__ > (limit)) fail(msg); \
    end \
  end

module tb_life;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned FLR_BUDGET = 20000;

  // Reset and fatal causes reported in event info
  localparam int unsigned CAUSE_CC_EN = 0;
  localparam int unsigned CAUSE_FLR = 1;
  localparam int unsigned CAUSE_VF_DISABLE = 2;
  localparam int unsigned CAUSE_ABRUPT = 3;
  localparam int unsigned CAUSE_ENABLE_CHECK = 4;
  localparam int unsigned CAUSE_BME = 5;
  localparam int unsigned CAUSE_FETCH = 6;
  localparam int unsigned CAUSE_CPL = 7;

  logic clk;
  logic rst_n;
  logic regs_life_cc_valid;
  cc_event_t regs_life_cc;
  logic [NUM_FUNC-1:0] fn_flr_req;
  logic [NUM_FUNC-1:0] fn_flr_done;
  logic [NUM_FUNC-1:0] fn_vf_en;
  logic [NUM_FUNC-1:0] fn_bme;
  csts_t [NUM_FUNC-1:0] life_fn_csts;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  logic [NUM_FUNC-1:0] life_fn_flr;
  logic life_regs_clear_valid;
  logic [FUNC_W-1:0] life_regs_clear_func;
  logic life_qctx_req_valid;
  logic life_qctx_req_ready;
  life_q_req_t life_qctx_req;
  logic qctx_life_done_valid;
  logic qctx_life_done_ok;
  logic life_track_abort_valid;
  logic [FUNC_W-1:0] life_track_abort_func;
  logic track_life_abort_done_valid;
  logic [FUNC_W-1:0] track_life_abort_done_func;
  logic life_atc_flush_valid;
  logic [FUNC_W-1:0] life_atc_flush_func;
  logic life_cpl_clear_valid;
  logic [FUNC_W-1:0] life_cpl_clear_func;
  logic life_cpl_clear_msix;
  logic life_fw_event_valid;
  logic life_fw_event_ready;
  fw_event_t life_fw_event;
  logic fw_life_shn_ack_valid;
  logic [FUNC_W-1:0] fw_life_shn_ack_func;
  logic [NUM_FUNC-1:0] arb_fn_busy;
  logic [NUM_FUNC-1:0] fetch_fn_busy;
  logic [NUM_FUNC-1:0] track_fn_busy;
  logic [NUM_FUNC-1:0] prp_fn_busy;
  logic [NUM_FUNC-1:0] dma_fn_busy;
  logic [NUM_FUNC-1:0] atc_fn_busy;
  logic [NUM_FUNC-1:0] cpl_fn_busy;
  logic fetch_life_fatal_valid;
  logic [FUNC_W-1:0] fetch_life_fatal_func;
  logic cpl_life_fatal_valid;
  logic [FUNC_W-1:0] cpl_life_fatal_func;
  glb_cfg_t fw_glb_cfg;
  logic [NUM_FUNC-1:0] race_arb_busy;
  logic [NUM_FUNC-1:0] race_fetch_busy;
  logic [NUM_FUNC-1:0] race_track_busy;

  bnv_life #(
      .NUM_FUNC(NUM_FUNC)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_life_cc_valid(regs_life_cc_valid),
      .regs_life_cc(regs_life_cc),
      .fn_flr_req(fn_flr_req),
      .fn_flr_done(fn_flr_done),
      .fn_vf_en(fn_vf_en),
      .fn_bme(fn_bme),
      .life_fn_csts(life_fn_csts),
      .life_fn_state(life_fn_state),
      .life_fn_gen(life_fn_gen),
      .life_fn_flr(life_fn_flr),
      .life_regs_clear_valid(life_regs_clear_valid),
      .life_regs_clear_func(life_regs_clear_func),
      .life_qctx_req_valid(life_qctx_req_valid),
      .life_qctx_req_ready(life_qctx_req_ready),
      .life_qctx_req_pend(),
      .life_qctx_req(life_qctx_req),
      .qctx_life_done_valid(qctx_life_done_valid),
      .qctx_life_done_ok(qctx_life_done_ok),
      .life_track_abort_valid(life_track_abort_valid),
      .life_track_abort_func(life_track_abort_func),
      .track_life_abort_done_valid(track_life_abort_done_valid),
      .track_life_abort_done_func(track_life_abort_done_func),
      .life_atc_flush_valid(life_atc_flush_valid),
      .life_atc_flush_func(life_atc_flush_func),
      .life_cpl_clear_valid(life_cpl_clear_valid),
      .life_cpl_clear_func(life_cpl_clear_func),
      .life_cpl_clear_msix(life_cpl_clear_msix),
      .life_fw_event_valid(life_fw_event_valid),
      .life_fw_event_ready(life_fw_event_ready),
      .life_fw_event(life_fw_event),
      .fw_life_shn_ack_valid(fw_life_shn_ack_valid),
      .fw_life_shn_ack_func(fw_life_shn_ack_func),
      .arb_fn_busy(arb_fn_busy | race_arb_busy),
      .fetch_fn_busy(fetch_fn_busy | race_fetch_busy),
      .track_fn_busy(track_fn_busy | race_track_busy),
      .prp_fn_busy(prp_fn_busy),
      .dma_fn_busy(dma_fn_busy),
      .atc_fn_busy(atc_fn_busy),
      .cpl_fn_busy(cpl_fn_busy),
      .fetch_life_fatal_valid(fetch_life_fatal_valid),
      .fetch_life_fatal_func(fetch_life_fatal_func),
      .cpl_life_fatal_valid(cpl_life_fatal_valid),
      .cpl_life_fatal_func(cpl_life_fatal_func),
      .fw_glb_cfg(fw_glb_cfg)
  );

  string test_name;
  int unsigned seed;
  int unsigned cycle;

  // Host view of each function
  logic [31:0] cc_cur[NUM_FUNC];
  logic [31:0] aqa_cur[NUM_FUNC];

  // Records from the monitors
  life_q_req_t qctx_seen[$];
  fw_event_t event_seen[$];
  int unsigned abort_count[NUM_FUNC];
  int unsigned abort_done_cycle[NUM_FUNC];
  bit abort_done_seen[NUM_FUNC];
  int unsigned flr_done_count[NUM_FUNC];
  int unsigned flr_done_cycle[NUM_FUNC];
  int unsigned regs_clear_count[NUM_FUNC];
  int unsigned cpl_clear_count[NUM_FUNC];
  bit cpl_clear_msix_last[NUM_FUNC];
  int unsigned max_flr_cycles;
  bit reset_seen[NUM_FUNC];

  // Responder settings
  int unsigned abort_delay_max;
  int unsigned qctx_delay_max;
  bit qctx_fail_next;
  int unsigned event_ready_pct;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s", test_name, reason);
    $fatal(1);
  endtask

  task automatic check(input bit ok, input string what);
    if (!ok) fail(what);
  endtask

  initial begin
    wait (cycle > WATCHDOG_CYCLES);
    fail("watchdog expired");
  end

  // Queue context store model: one request at a time, done after a random delay
  initial begin
    bit busy;
    int unsigned delay;
    life_qctx_req_ready = 1'b0;
    qctx_life_done_valid = 1'b0;
    qctx_life_done_ok = 1'b0;
    busy = 1'b0;
    delay = 0;
    forever begin
      @(negedge clk);
      qctx_life_done_valid = 1'b0;
      qctx_life_done_ok = 1'b0;
      if (!rst_n) begin
        life_qctx_req_ready = 1'b0;
        busy = 1'b0;
      end else if (busy) begin
        life_qctx_req_ready = 1'b0;
        if (delay == 0) begin
          qctx_life_done_valid = 1'b1;
          qctx_life_done_ok = !qctx_fail_next;
          qctx_fail_next = 1'b0;
          busy = 1'b0;
        end else begin
          delay--;
        end
      end else begin
        life_qctx_req_ready = ($urandom % 2) == 0;
        if (life_qctx_req_valid && life_qctx_req_ready) begin
          // Taken at the coming edge
          qctx_seen.push_back(life_qctx_req);
          if (life_qctx_req.clear) begin
            int unsigned f;
            f = 32'(life_qctx_req.func);
            check(abort_done_seen[f], "queue clear requested before the abort finished");
            check(
                !arb_fn_busy[f] && !fetch_fn_busy[f] && !track_fn_busy[f] && !prp_fn_busy[f] &&
                  !dma_fn_busy[f] && !atc_fn_busy[f] && !cpl_fn_busy[f],
                "queue clear requested while the function is still busy");
          end
          busy  = 1'b1;
          delay = $urandom % (qctx_delay_max + 1);
        end
      end
    end
  end

  // Tracker model: every function abort completes after its own random delay
  initial begin
    int unsigned remaining[NUM_FUNC];
    track_life_abort_done_valid = 1'b0;
    track_life_abort_done_func  = '0;
    for (int f = 0; f < NUM_FUNC; f++) remaining[f] = 0;
    forever begin
      @(negedge clk);
      track_life_abort_done_valid = 1'b0;
      if (!rst_n) begin
        for (int f = 0; f < NUM_FUNC; f++) remaining[f] = 0;
      end else if (life_track_abort_valid) begin
        int unsigned f;
        f = 32'(life_track_abort_func);
        check(life_atc_flush_valid && life_atc_flush_func == life_track_abort_func,
              "translation flush must go with the abort");
        check(life_fn_state[f] == FN_RESET, "abort sent for a function not in reset");
        check(remaining[f] == 0, "second abort while one is open");
        abort_count[f]++;
        abort_done_seen[f] = 1'b0;
        remaining[f] = 2 + ($urandom % (abort_delay_max + 1));
      end
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (remaining[f] > 1) remaining[f]--;
      end
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (remaining[f] == 1 && !track_life_abort_done_valid) begin
          remaining[f] = 0;
          track_life_abort_done_valid = 1'b1;
          track_life_abort_done_func = FUNC_W'(f);
          abort_done_seen[f] = 1'b1;
          abort_done_cycle[f] = cycle;
        end
      end
    end
  end

  // Firmware event sink with random ready
  initial begin
    life_fw_event_ready = 1'b0;
    forever begin
      @(negedge clk);
      life_fw_event_ready = rst_n && (($urandom % 100) < event_ready_pct);
      if (rst_n && life_fw_event_valid && life_fw_event_ready) begin
        event_seen.push_back(life_fw_event);
      end
    end
  end

  // Finish pulses
  always @(negedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (fn_flr_done[f]) begin
          flr_done_count[f]++;
          flr_done_cycle[f] = cycle;
          if (abort_done_cycle[f] + FLR_BUDGET < cycle) fail("FLR finished past its budget");
          if (cycle - abort_done_cycle[f] > max_flr_cycles) begin
            max_flr_cycles = cycle - abort_done_cycle[f];
          end
        end
      end
      if (life_regs_clear_valid) begin
        regs_clear_count[32'(life_regs_clear_func)]++;
        check(
            life_cpl_clear_valid && life_cpl_clear_func == life_regs_clear_func &&
              life_cpl_clear_msix,
            "register clear without the MSI-X clear");
      end
      if (life_cpl_clear_valid) begin
        cpl_clear_count[32'(life_cpl_clear_func)]++;
        cpl_clear_msix_last[32'(life_cpl_clear_func)] = life_cpl_clear_msix;
      end
    end
  end

  always @(negedge clk) begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (life_fn_state[f] == FN_RESET) reset_seen[f] = 1'b1;
    end
  end

  // Generation moves only when a reset starts, by one
  initial begin
    logic [NUM_FUNC-1:0][GEN_W-1:0] gen_last;
    fn_state_e [NUM_FUNC-1:0] state_last;
    gen_last   = '0;
    state_last = '{default: FN_OFF};
    forever begin
      @(negedge clk);
      if (rst_n) begin
        for (int f = 0; f < NUM_FUNC; f++) begin
          if (life_fn_gen[f] != gen_last[f]) begin
            check(life_fn_gen[f] == gen_last[f] + 1, "generation jumped");
            check(life_fn_state[f] == FN_RESET && state_last[f] != FN_RESET,
                  "generation moved outside a reset start");
          end
          if (life_fn_state[f] == FN_RESET && state_last[f] != FN_RESET) begin
            check(life_fn_gen[f] == gen_last[f] + 1, "reset started without a new generation");
          end
        end
        gen_last   = life_fn_gen;
        state_last = life_fn_state;
      end else begin
        gen_last   = '0;
        state_last = '{default: FN_OFF};
      end
    end
  end

  // The register hide flag is high exactly while a reset that includes an FLR or VF disable runs
  bit flr_asked[NUM_FUNC];
  int unsigned flr_flag_cycles[NUM_FUNC];
  int unsigned ctrl_reset_cycles[NUM_FUNC];

  initial begin
    logic [NUM_FUNC-1:0] vf_last;
    fn_state_e [NUM_FUNC-1:0] state_last;
    vf_last = '1;
    state_last = '{default: FN_OFF};
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        for (int f = 0; f < NUM_FUNC; f++) begin
          flr_asked[f] = 1'b0;
          check(!life_fn_flr[f], "register hide flag high in reset");
        end
        vf_last = '1;
        state_last = '{default: FN_OFF};
      end else begin
        for (int f = 0; f < NUM_FUNC; f++) begin
          if (state_last[f] == FN_RESET && life_fn_state[f] != FN_RESET) flr_asked[f] = 1'b0;
          if (fn_flr_req[f] || (f != 0 && vf_last[f] && !fn_vf_en[f])) flr_asked[f] = 1'b1;
          if (life_fn_state[f] == FN_RESET) begin
            check(life_fn_flr[f] == flr_asked[f], $sformatf(
                  "function %0d register hide flag %0b during a reset, expected %0b",
                  f,
                  life_fn_flr[f],
                  flr_asked[f]
                  ));
            if (life_fn_flr[f]) flr_flag_cycles[f]++;
            else ctrl_reset_cycles[f]++;
          end else begin
            check(!life_fn_flr[f], $sformatf("function %0d register hide flag outside a reset", f));
          end
        end
        vf_last = fn_vf_en;
        state_last = life_fn_state;
      end
    end
  end

  // Arbiter stand-in for the shutdown race. Its pick candidates and its pick are registered like
  // the arbiter's, so a doorbell grant pops two cycles after the run state it was picked on. The
  // command is then counted by the arbiter, the fetch engine and the tracker in turn, with no gap.
  localparam int unsigned RACE_FUNC = 2;
  int unsigned race_rung;
  int unsigned race_taken;
  logic race_cand_q;
  logic race_pick_q;
  int unsigned race_left[3];
  int unsigned race_hold[3];
  int unsigned race_pop_cycle;
  bit race_late;

  // A controller reset deletes the SQ, so a doorbell still pending then is dropped
  always @(posedge clk) begin
    bit pending;
    bit pop;
    pending = (race_rung != race_taken);
    pop = race_pick_q && pending;
    if (!rst_n || life_fn_state[RACE_FUNC] == FN_OFF) begin
      race_taken  <= race_rung;
      race_cand_q <= 1'b0;
      race_pick_q <= 1'b0;
      race_left   <= '{default: 0};
    end else begin
      race_cand_q <= pending && !pop && (life_fn_state[RACE_FUNC] == FN_RUN);
      race_pick_q <= race_cand_q && !pop;
      if (pop) begin
        race_taken <= race_taken + 1;
        race_late <= (life_fn_state[RACE_FUNC] != FN_RUN);
        race_pop_cycle <= cycle;
        race_left <= race_hold;
      end else if (race_left[0] != 0) begin
        race_left[0] <= race_left[0] - 1;
      end else if (race_left[1] != 0) begin
        race_left[1] <= race_left[1] - 1;
      end else if (race_left[2] != 0) begin
        race_left[2] <= race_left[2] - 1;
      end
    end
  end

  always_comb begin
    race_arb_busy = '0;
    race_fetch_busy = '0;
    race_track_busy = '0;
    race_arb_busy[RACE_FUNC] = (race_left[0] != 0);
    race_fetch_busy[RACE_FUNC] = (race_left[0] == 0) && (race_left[1] != 0);
    race_track_busy[RACE_FUNC] = (race_left[0] == 0) && (race_left[1] == 0) &&
        (race_left[2] != 0);
  end

  // Host and sideband drivers
  // The register target passes on bus mastering as RX saw it when it took the write, which is the
  // present level unless the caller gives another
  task automatic cc_write(input int unsigned f, input logic [31:0] cc_new, input int bme_at_rx = -1);
    @(negedge clk);
    regs_life_cc_valid = 1'b1;
    regs_life_cc.func = FUNC_W'(f);
    regs_life_cc.bme = (bme_at_rx < 0) ? fn_bme[f] : bme_at_rx[0];
    regs_life_cc.cc_old = cc_cur[f];
    regs_life_cc.cc_new = cc_new;
    regs_life_cc.aqa = aqa_cur[f];
    regs_life_cc.asq = 64'h1000_0000 + 64'(f) * 64'h10_0000 + 64'(aqa_cur[f][11:0]) * 64'h1000;
    regs_life_cc.acq = 64'h2000_0000 + 64'(f) * 64'h10_0000 + 64'(aqa_cur[f][27:16]) * 64'h1000;
    cc_cur[f] = cc_new;
    reset_seen[f] = 1'b0;
    @(negedge clk);
    regs_life_cc_valid = 1'b0;
  endtask

  task automatic flr_pulse(input logic [NUM_FUNC-1:0] funcs);
    @(negedge clk);
    fn_flr_req = funcs;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (funcs[f]) reset_seen[f] = 1'b0;
    end
    @(negedge clk);
    fn_flr_req = '0;
  endtask

  task automatic set_busy(input int unsigned f, input bit value);
    arb_fn_busy[f]   = value;
    fetch_fn_busy[f] = value;
    track_fn_busy[f] = value;
    prp_fn_busy[f]   = value;
    dma_fn_busy[f]   = value;
    atc_fn_busy[f]   = value;
    cpl_fn_busy[f]   = value;
  endtask

  // Each busy flag of f drops at its own random time, some before and some after the abort ends
  task automatic drop_busy_randomly(input int unsigned f, input int unsigned span);
    int unsigned when[7];
    for (int i = 0; i < 7; i++) when[i] = $urandom % (span + 1);
    for (int t = 0; t <= span; t++) begin
      @(negedge clk);
      if (when[0] == t) fetch_fn_busy[f] = 1'b0;
      if (when[1] == t) track_fn_busy[f] = 1'b0;
      if (when[2] == t) prp_fn_busy[f] = 1'b0;
      if (when[3] == t) dma_fn_busy[f] = 1'b0;
      if (when[4] == t) atc_fn_busy[f] = 1'b0;
      if (when[5] == t) cpl_fn_busy[f] = 1'b0;
      if (when[6] == t) arb_fn_busy[f] = 1'b0;
    end
  endtask

  function automatic int find_event(input int unsigned f, input fw_event_code_e code);
    foreach (event_seen[i]) begin
      if (event_seen[i].func == FUNC_W'(f) && event_seen[i].code == code) return i;
    end
    return -1;
  endfunction

  task automatic expect_event(input int unsigned f, input fw_event_code_e code,
                              input int unsigned info_bit);
    int index;
    `WAIT_FOR(find_event(f, code) >= 0, 2000, $sformatf("no event %0d for function %0d", code, f))
    index = find_event(f, code);
    if (code != EV_SHUTDOWN) begin
      check(event_seen[index].info[info_bit], $sformatf(
            "event %0d of function %0d has info %0h, expected bit %0d",
            code,
            f,
            event_seen[index].info,
            info_bit
            ));
    end
    event_seen.delete(index);
  endtask

  // Enable with a valid admin pair and check the chain
  task automatic enable(input int unsigned f, input int unsigned asqs = 31,
                        input int unsigned acqs = 15);
    int unsigned first;
    aqa_cur[f] = {4'd0, 12'(acqs), 4'd0, 12'(asqs)};
    first = qctx_seen.size();
    cc_write(f, 32'h0046_0001);
    `WAIT_FOR(qctx_seen.size() > first, 2000, "enable sent no admin queue request")
    check(!qctx_seen[first].clear, "enable must ask for the admin pair, not a clear");
    check(qctx_seen[first].func == FUNC_W'(f), "admin pair request names the wrong function");
    check(qctx_seen[first].asqs == 12'(asqs) && qctx_seen[first].acqs == 12'(acqs),
          "admin pair sizes differ from AQA");
    check(qctx_seen[first].asq == regs_life_cc.asq, "admin SQ base differs from ASQ");
    check(qctx_seen[first].acq == regs_life_cc.acq, "admin CQ base differs from ACQ");
    `WAIT_FOR(life_fn_csts[f].rdy, 2000, "CSTS.RDY never set")
    check(life_fn_state[f] == FN_RUN, "enabled function is not running");
    check(!life_fn_csts[f].cfs, "CFS set on a good enable");
  endtask

  // Run a reset to its end with the busy flags already set by the caller
  task automatic finish_reset(input int unsigned f);
    `WAIT_FOR(reset_seen[f], 2000, "reset did not start")
    `WAIT_FOR(abort_done_seen[f], 5000, "abort never finished")
    `WAIT_FOR(life_fn_state[f] != FN_RESET, FLR_BUDGET, "reset did not finish")
    // Let the pulse monitors see the finishing cycle
    @(negedge clk);
  endtask

  // Tests
  task automatic test_enable();
    enable(0);
    // Enable check failures
    aqa_cur[1] = 32'h000f_0000;
    cc_write(1, 32'h0046_0001);
    `WAIT_FOR(life_fn_csts[1].cfs, 100, "ASQS of 0 must set CFS")
    check(!life_fn_csts[1].rdy && life_fn_state[1] == FN_FATAL, "failed enable state");
    expect_event(1, EV_FATAL, CAUSE_ENABLE_CHECK);
    cc_write(1, 32'h0046_0000);
    finish_reset(1);
    check(life_fn_csts[1] == '0 && life_fn_state[1] == FN_OFF, "reset after a failed enable");
    expect_event(1, EV_RESET_DONE, CAUSE_CC_EN);
    aqa_cur[2] = 32'h0000_000f;
    cc_write(2, 32'h0046_0001);
    `WAIT_FOR(life_fn_csts[2].cfs, 100, "ACQS of 0 must set CFS")
    aqa_cur[3] = 32'h000f_000f;
    cc_write(3, 32'h0046_0001 | (32'd5 << 7));
    `WAIT_FOR(life_fn_csts[3].cfs, 100, "CC.MPS above CAP.MPSMAX must set CFS")
    cc_write(3, 32'h0046_0000);
    finish_reset(3);
    cc_write(3, 32'h0046_0001 | (32'd1 << 4));
    `WAIT_FOR(life_fn_csts[3].cfs, 100, "CC.CSS other than 0 must set CFS")
    cc_write(3, 32'h0046_0000);
    finish_reset(3);
    cc_write(3, 32'h0046_0001 | (32'd4 << 7));
    `WAIT_FOR(life_fn_csts[3].rdy, 2000, "CC.MPS equal to CAP.MPSMAX must enable")
    // A failed admin pair setup is fatal too
    qctx_fail_next = 1'b1;
    aqa_cur[1] = 32'h0003_0003;
    cc_write(1, 32'h0046_0001);
    `WAIT_FOR(life_fn_csts[1].cfs, 2000, "failed admin setup must set CFS")
    check(!life_fn_csts[1].rdy, "RDY after a failed admin setup");
  endtask

  task automatic test_cc_clear();
    logic [GEN_W-1:0] gen_before;
    enable(2);
    gen_before = life_fn_gen[2];
    set_busy(2, 1'b1);
    cc_write(2, 32'h0046_0000);
    `WAIT_FOR(life_fn_state[2] == FN_RESET, 10, "CC.EN clear did not start a reset")
    check(life_fn_gen[2] == gen_before + 1, "generation did not advance");
    check(life_fn_csts[2].rdy, "RDY must stay set until the reset finishes");
    `WAIT_FOR(abort_count[2] == 1, 50, "no abort sent")
    drop_busy_randomly(2, 300);
    finish_reset(2);
    check(life_fn_state[2] == FN_OFF && life_fn_csts[2] == '0, "CC.EN clear end state");
    check(cpl_clear_count[2] == 1 && !cpl_clear_msix_last[2], "CC.EN clear keeps MSI-X");
    check(regs_clear_count[2] == 0, "CC.EN clear must not clear the registers");
    check(flr_done_count[2] == 0, "CC.EN clear pulsed FLR done");
    check(qctx_seen[qctx_seen.size()-1].clear && qctx_seen[qctx_seen.size()-1].func == 2,
          "no queue clear for the function");
    expect_event(2, EV_RESET_DONE, CAUSE_CC_EN);
    // Enable again afterwards
    enable(2);
  endtask

  task automatic test_flr_busy(input int unsigned rounds);
    for (int r = 0; r < rounds; r++) begin
      int unsigned f;
      logic [GEN_W-1:0] gen_before;
      int unsigned done_before;
      f = 1 + ($urandom % (NUM_FUNC - 1));
      if (life_fn_state[f] != FN_RUN) enable(f);
      set_busy(f, 1'b1);
      gen_before = life_fn_gen[f];
      done_before = flr_done_count[f];
      abort_delay_max = $urandom % 400;
      flr_pulse(NUM_FUNC'(1) << f);
      fork
        drop_busy_randomly(f, $urandom % 2000);
      join_none
      finish_reset(f);
      @(negedge clk);
      check(flr_done_count[f] == done_before + 1, "FLR done must pulse exactly once");
      check(life_fn_gen[f] == gen_before + 1, "FLR generation");
      check(life_fn_state[f] == FN_OFF && life_fn_csts[f] == '0, "FLR end state");
      check(cpl_clear_msix_last[f], "FLR must clear the MSI-X table");
      check(regs_clear_count[f] > 0, "FLR must clear the registers");
      expect_event(f, EV_RESET_DONE, CAUSE_FLR);
      wait fork;
      cc_cur[f] = '0;
    end
    $display("longest FLR from abort done to FLR done: %0d cycles", max_flr_cycles);
  endtask

  task automatic test_shutdown();
    enable(1);
    abort_count[1]   = 0;
    track_fn_busy[1] = 1'b1;
    cc_write(1, 32'h0046_4001);
    `WAIT_FOR(life_fn_csts[1].shst_busy, 10, "SHST did not go to 01b")
    check(life_fn_state[1] == FN_DRAIN, "normal shutdown must drain");
    repeat (200) @(negedge clk);
    check(find_event(1, EV_SHUTDOWN) < 0, "shutdown event while commands are in flight");
    track_fn_busy[1] = 1'b0;
    expect_event(1, EV_SHUTDOWN, 0);
    repeat (50) @(negedge clk);
    check(life_fn_csts[1].shst_busy && !life_fn_csts[1].shst_done,
          "SHST must wait for the firmware acknowledge");
    @(negedge clk);
    fw_life_shn_ack_valid = 1'b1;
    fw_life_shn_ack_func  = FUNC_W'(1);
    @(negedge clk);
    fw_life_shn_ack_valid = 1'b0;
    `WAIT_FOR(life_fn_csts[1].shst_done, 10, "SHST did not go to 10b after the acknowledge")
    check(!life_fn_csts[1].shst_busy, "SHST encodes both states");
    check(abort_count[1] == 0, "normal shutdown must not abort commands");
    // Host resets the controller afterwards
    cc_write(1, 32'h0046_0000);
    finish_reset(1);
    check(life_fn_csts[1] == '0 && life_fn_state[1] == FN_OFF, "reset after shutdown");
    expect_event(1, EV_RESET_DONE, CAUSE_CC_EN);
    // Abrupt shutdown runs the reset sequence and then reports complete
    enable(1);
    set_busy(1, 1'b1);
    abort_count[1] = 0;
    cc_write(1, 32'h0046_8001);
    `WAIT_FOR(life_fn_state[1] == FN_RESET, 10, "abrupt shutdown did not start a reset")
    check(life_fn_csts[1].shst_busy, "abrupt shutdown SHST 01b while running");
    drop_busy_randomly(1, 200);
    finish_reset(1);
    check(life_fn_csts[1].shst_done && !life_fn_csts[1].shst_busy,
          "abrupt shutdown must end with SHST 10b");
    check(abort_count[1] == 1, "abrupt shutdown must abort the function");
    expect_event(1, EV_RESET_DONE, CAUSE_ABRUPT);
    cc_write(1, 32'h0046_0000);
    finish_reset(1);
    check(life_fn_csts[1] == '0 && life_fn_state[1] == FN_OFF, "reset after abrupt shutdown");
  endtask

  // CC.SHN = 01b written in each cycle offset around a doorbell and its grant. The shutdown event
  // must wait for a command granted on the last running cycles, and no grant may follow it.
  task automatic test_shn_race();
    int unsigned granted;
    int unsigned late;
    int unsigned stopped;
    granted = 0;
    late = 0;
    stopped = 0;
    event_ready_pct = 100;
    for (int offset = -3; offset <= 6; offset++) begin
      int index;
      int unsigned taken_before;
      int unsigned event_cycle;
      enable(RACE_FUNC);
      repeat (3) @(negedge clk);
      taken_before = race_taken;
      race_hold[0] = 1 + ($urandom % 3);
      race_hold[1] = 2 + ($urandom % 4);
      race_hold[2] = 3 + ($urandom % 8);
      fork
        begin
          repeat (4) @(negedge clk);
          race_rung++;
        end
        begin
          repeat (3 + offset) @(negedge clk);
          cc_write(RACE_FUNC, 32'h0046_4001);
        end
      join
      `WAIT_FOR(find_event(RACE_FUNC, EV_SHUTDOWN) >= 0, 200, $sformatf(
                "offset %0d: no shutdown event", offset))
      event_cycle = cycle;
      index = find_event(RACE_FUNC, EV_SHUTDOWN);
      event_seen.delete(index);
      repeat (20) @(negedge clk);

      // Granted commands complete first, a doorbell left behind stays pending
      if (race_taken != taken_before) begin
        granted++;
        if (race_late) late++;
        check(race_pop_cycle + race_hold[0] + race_hold[1] + race_hold[2] < event_cycle,
              $sformatf("offset %0d: shutdown event at cycle %0d before the command granted at %0d completed",
                        offset, event_cycle, race_pop_cycle));
        check(race_pop_cycle < event_cycle, $sformatf("offset %0d: grant after the shutdown event",
                                                      offset));
      end else begin
        stopped++;
        check(race_rung != race_taken, $sformatf("offset %0d: doorbell lost", offset));
      end
      check(life_fn_csts[RACE_FUNC].shst_busy, "SHST must stay 01b until the acknowledge");

      @(negedge clk);
      fw_life_shn_ack_valid = 1'b1;
      fw_life_shn_ack_func  = FUNC_W'(RACE_FUNC);
      @(negedge clk);
      fw_life_shn_ack_valid = 1'b0;
      `WAIT_FOR(life_fn_csts[RACE_FUNC].shst_done, 10, "SHST did not go to 10b after the acknowledge")
      cc_write(RACE_FUNC, 32'h0046_0000);
      finish_reset(RACE_FUNC);
      expect_event(RACE_FUNC, EV_RESET_DONE, CAUSE_CC_EN);
    end
    $display("shutdown race: %0d granted (%0d after the stop), %0d stopped before the grant",
             granted, late, stopped);
    check(late > 0 && stopped > 0, "the offsets missed the race window");
    event_ready_pct = 60;
  endtask

  task automatic test_cfs();
    enable(0);
    enable(3);
    @(negedge clk);
    fn_bme[0] = 1'b0;
    `WAIT_FOR(life_fn_csts[0].cfs, 10, "bus master disable must set CFS")
    check(life_fn_state[0] == FN_FATAL, "CFS state");
    check(life_fn_state[3] == FN_RUN, "another function was touched");
    expect_event(0, EV_FATAL, CAUSE_BME);
    @(negedge clk);
    fetch_life_fatal_valid = 1'b1;
    fetch_life_fatal_func  = FUNC_W'(3);
    @(negedge clk);
    fetch_life_fatal_valid = 1'b0;
    `WAIT_FOR(life_fn_csts[3].cfs, 10, "fetch failure must set CFS")
    expect_event(3, EV_FATAL, CAUSE_FETCH);
    // Reset clears CFS
    fn_bme[0] = 1'b1;
    cc_write(0, 32'h0046_0000);
    finish_reset(0);
    check(life_fn_csts[0] == '0 && life_fn_state[0] == FN_OFF, "CFS after reset");
    cc_write(3, 32'h0046_0000);
    finish_reset(3);
    enable(3);
    @(negedge clk);
    cpl_life_fatal_valid = 1'b1;
    cpl_life_fatal_func  = FUNC_W'(3);
    @(negedge clk);
    cpl_life_fatal_valid = 1'b0;
    `WAIT_FOR(life_fn_csts[3].cfs, 10, "CQE write failure must set CFS")
    expect_event(3, EV_FATAL, CAUSE_CPL);
    // A disabled function ignores bus master changes
    fn_bme[2] = 1'b0;
    repeat (5) @(negedge clk);
    check(!life_fn_csts[2].cfs && life_fn_state[2] == FN_OFF, "CFS on a disabled function");
    fn_bme[2] = 1'b1;
  endtask

  // Bus master cleared at every point of the enable is fatal, whether the fall comes before or
  // after the admin queues are up. Bus mastering already off at the write is not a fall.
  task automatic test_bme_enable();
    int unsigned f = 1;
    aqa_cur[f] = {4'd0, 12'd15, 4'd0, 12'd31};
    for (int offset = 0; offset < 40; offset += 3) begin
      cc_write(f, 32'h0046_0001);
      repeat (offset) @(negedge clk);
      fn_bme[f] = 1'b0;
      `WAIT_FOR(life_fn_csts[f].cfs, 2000, $sformatf("no CFS for a fall %0d cycles into the enable", offset))
      check(life_fn_state[f] == FN_FATAL, $sformatf("not fatal after a fall at %0d", offset));
      check(life_fn_csts[f].rdy, $sformatf("CSTS.RDY clear with CFS after a fall at %0d", offset));
      expect_event(f, EV_FATAL, CAUSE_BME);
      fn_bme[f] = 1'b1;
      cc_write(f, 32'h0046_0000);
      finish_reset(f);
      expect_event(f, EV_RESET_DONE, CAUSE_CC_EN);
    end

    // Fall after RX took the write and before it reached the lifecycle
    fn_bme[f] = 1'b0;
    cc_write(f, 32'h0046_0001, 1);
    `WAIT_FOR(life_fn_csts[f].cfs, 2000, "no CFS for a fall ahead of the write's arrival")
    expect_event(f, EV_FATAL, CAUSE_BME);
    fn_bme[f] = 1'b1;
    cc_write(f, 32'h0046_0000);
    finish_reset(f);
    expect_event(f, EV_RESET_DONE, CAUSE_CC_EN);

    // Off before the write
    fn_bme[f] = 1'b0;
    repeat (2) @(negedge clk);
    enable(f);
    repeat (50) @(negedge clk);
    check(!life_fn_csts[f].cfs && life_fn_state[f] == FN_RUN, "CFS with bus mastering off at the write");
    fn_bme[f] = 1'b1;
  endtask

  task automatic test_en_held();
    int unsigned requests_before;
    enable(3);
    set_busy(3, 1'b1);
    cc_write(3, 32'h0046_0000);
    `WAIT_FOR(abort_count[3] == 1, 50, "no abort")
    // New admin sizes written while the reset drains
    aqa_cur[3] = 32'h0007_0009;
    requests_before = qctx_seen.size();
    cc_write(3, 32'h0046_0001);
    repeat (300) @(negedge clk);
    check(qctx_seen.size() == requests_before, "held enable reached the queue store early");
    check(life_fn_state[3] == FN_RESET, "reset ended while the function was busy");
    set_busy(3, 1'b0);
    `WAIT_FOR(qctx_seen.size() >= requests_before + 2, 5000, "held enable never applied")
    check(qctx_seen[requests_before].clear, "queue clear first");
    check(
        !qctx_seen[requests_before+1].clear && qctx_seen[requests_before+1].asqs == 12'd9 &&
          qctx_seen[requests_before+1].acqs == 12'd7,
        "held enable uses the new AQA");
    `WAIT_FOR(life_fn_csts[3].rdy && life_fn_state[3] == FN_RUN, 2000, "held enable did not finish")
    expect_event(3, EV_RESET_DONE, CAUSE_CC_EN);
  endtask

  task automatic test_two_resets();
    logic [NUM_FUNC-1:0][GEN_W-1:0] gen_before;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (life_fn_state[f] != FN_RUN) enable(f);
    end
    gen_before = life_fn_gen;
    for (int f = 0; f < NUM_FUNC; f++) abort_count[f] = 0;
    set_busy(1, 1'b1);
    set_busy(2, 1'b1);
    abort_delay_max = 300;
    flr_pulse(4'b0110);
    fork
      drop_busy_randomly(1, 1500);
      drop_busy_randomly(2, 1500);
    join_none
    `WAIT_FOR(flr_done_count[1] == 1 && flr_done_count[2] == 1, 3 * FLR_BUDGET,
              "both FLRs must finish")
    wait fork;
    check(life_fn_gen[1] == gen_before[1] + 1 && life_fn_gen[2] == gen_before[2] + 1,
          "both generations advance once");
    check(life_fn_gen[0] == gen_before[0] && life_fn_gen[3] == gen_before[3],
          "other functions keep their generation");
    check(
        life_fn_state[0] == FN_RUN && life_fn_state[3] == FN_RUN && life_fn_csts[0].rdy &&
          life_fn_csts[3].rdy,
        "other functions keep running");
    check(abort_count[0] == 0 && abort_count[3] == 0, "other functions were aborted");
    expect_event(1, EV_RESET_DONE, CAUSE_FLR);
    expect_event(2, EV_RESET_DONE, CAUSE_FLR);
    // VF disable of function 3, and of function 0 which is ignored
    cc_cur[1] = '0;
    cc_cur[2] = '0;
    reset_seen[3] = 1'b0;
    fn_vf_en = 4'b0110;
    `WAIT_FOR(life_fn_state[3] == FN_RESET, 10, "VF disable did not reset the function")
    finish_reset(3);
    check(regs_clear_count[3] == 1 && cpl_clear_msix_last[3] && flr_done_count[3] == 1,
          "VF disable clears registers and MSI-X and pulses FLR done once");
    expect_event(3, EV_RESET_DONE, CAUSE_VF_DISABLE);
    repeat (20) @(negedge clk);
    check(life_fn_state[0] == FN_RUN, "function 0 has no VF enable");
  endtask

  // Requests that meet a reset already running, or an enable in progress
  task automatic test_merge();
    logic [GEN_W-1:0] gen_before;
    int unsigned first;
    int index;
    reset_dut();
    // FLR during a CC.EN reset joins it
    enable(2);
    gen_before = life_fn_gen[2];
    set_busy(2, 1'b1);
    cc_write(2, 32'h0046_0000);
    `WAIT_FOR(abort_count[2] == 1, 50, "no abort")
    flr_pulse(4'b0100);
    repeat (30) @(negedge clk);
    drop_busy_randomly(2, 200);
    finish_reset(2);
    check(abort_count[2] == 1 && life_fn_gen[2] == gen_before + 1, "FLR must join the reset");
    check(flr_done_count[2] == 1 && regs_clear_count[2] == 1 && cpl_clear_msix_last[2],
          "joined FLR must finish as an FLR");
    `WAIT_FOR(find_event(2, EV_RESET_DONE) >= 0, 2000, "no reset done event")
    index = find_event(2, EV_RESET_DONE);
    check(event_seen[index].info[CAUSE_CC_EN] && event_seen[index].info[CAUSE_FLR],
          "reset done info must name both causes");
    event_seen.delete(index);
    cc_cur[2] = '0;
    // A held enable is dropped when CC.EN is cleared again before the reset ends
    enable(1);
    set_busy(1, 1'b1);
    cc_write(1, 32'h0046_0000);
    cc_write(1, 32'h0046_0001);
    cc_write(1, 32'h0046_0000);
    first = qctx_seen.size();
    set_busy(1, 1'b0);
    finish_reset(1);
    repeat (100) @(negedge clk);
    check(qctx_seen.size() == first + 1 && qctx_seen[first].clear, "cancelled enable applied");
    check(life_fn_state[1] == FN_OFF && !life_fn_csts[1].rdy, "cancelled enable state");
    // FLR while the admin pair is being set up waits for it, then resets
    qctx_delay_max = 200;
    aqa_cur[3] = 32'h0003_0003;
    first = qctx_seen.size();
    gen_before = life_fn_gen[3];
    cc_write(3, 32'h0046_0001);
    `WAIT_FOR(qctx_seen.size() > first, 2000, "no admin pair request")
    flr_pulse(4'b1000);
    finish_reset(3);
    check(life_fn_gen[3] == gen_before + 1 && flr_done_count[3] == 1,
          "FLR during enable must run after the setup");
    check(life_fn_state[3] == FN_OFF && life_fn_csts[3] == '0, "FLR during enable end state");
    qctx_delay_max = 20;
  endtask

  // Registers stay visible through a controller reset and are hidden once an FLR joins it
  task automatic test_flr_flag();
    enable(1);
    enable(3);
    set_busy(1, 1'b1);
    cc_write(1, 32'h0046_0000);
    `WAIT_FOR(abort_count[1] == 1, 50, "no abort")
    repeat (40) @(negedge clk);
    check(ctrl_reset_cycles[1] >= 40 && flr_flag_cycles[1] == 0,
          "CC.EN reset must leave the registers visible");
    flr_pulse(4'b0010);
    repeat (40) @(negedge clk);
    check(flr_flag_cycles[1] >= 40, "an FLR joining the reset must hide the registers");
    drop_busy_randomly(1, 100);
    finish_reset(1);
    check(!life_fn_flr[1] && life_fn_state[1] == FN_OFF, "hide flag after the FLR");
    cc_cur[1] = '0;
    // Abrupt shutdown keeps the registers visible, VF disable hides them
    cc_write(3, 32'h0046_8001);
    finish_reset(3);
    check(flr_flag_cycles[3] == 0 && ctrl_reset_cycles[3] > 0, "abrupt shutdown hid registers");
    fn_vf_en = 4'b0111;
    reset_seen[3] = 1'b0;
    `WAIT_FOR(life_fn_state[3] == FN_RESET, 10, "VF disable did not reset the function")
    finish_reset(3);
    check(flr_flag_cycles[3] > 0, "VF disable must hide the registers");
  endtask

  // CC.EN = 1 and an FLR of the same function close together, in either order. The register
  // target can take the write just before the FLR and pass it on just after, so the FLR must
  // leave the function disabled whichever of the two reaches the unit first.
  task automatic test_flr_en_race();
    for (int delay = -3; delay <= 3; delay++) begin
      int unsigned done_before;
      int last_clear;
      int index;
      done_before = flr_done_count[1];
      aqa_cur[1] = 32'h000f_001f;
      set_busy(1, 1'b1);
      fork
        begin
          repeat ((delay > 0) ? delay : 0) @(negedge clk);
          cc_write(1, 32'h0046_0001);
        end
        begin
          repeat ((delay < 0) ? -delay : 0) @(negedge clk);
          flr_pulse(4'b0010);
        end
      join
      repeat (30) @(negedge clk);
      set_busy(1, 1'b0);
      finish_reset(1);
      repeat (300) @(negedge clk);

      check(flr_done_count[1] == done_before + 1, $sformatf(
            "CC.EN = 1 %0d cycles after the FLR: FLR done pulsed %0d times",
            delay,
            flr_done_count[1] - done_before
            ));
      check(life_fn_state[1] == FN_OFF && life_fn_csts[1] == '0, $sformatf(
            "CC.EN = 1 %0d cycles after the FLR: state %s, CSTS %04b after the FLR, expected off",
            delay,
            life_fn_state[1].name(),
            life_fn_csts[1]
            ));
      last_clear = -1;
      foreach (qctx_seen[i]) begin
        if (qctx_seen[i].func == 1 && qctx_seen[i].clear) last_clear = i;
      end
      check(last_clear >= 0, "FLR sent no queue clear");
      foreach (qctx_seen[i]) begin
        check(i <= last_clear || qctx_seen[i].func != 1, $sformatf(
              "CC.EN = 1 %0d cycles after the FLR: admin pair set up after the FLR", delay));
      end
      `WAIT_FOR(find_event(1, EV_RESET_DONE) >= 0, 2000, "no reset done event")
      index = find_event(1, EV_RESET_DONE);
      check(event_seen[index].info == 32'(1 << CAUSE_FLR), $sformatf(
            "CC.EN = 1 %0d cycles after the FLR: reset done info %0h", delay,
            event_seen[index].info));
      event_seen.delete(index);
      check(find_event(1, EV_FATAL) < 0, "fatal event from the enable");
      cc_cur[1] = '0;
    end
  endtask

  // CC.EN = 0 or a shutdown written gap cycles before an FLR or VF disable, counted from the last
  // beat of the write on RX. The write reaches this unit four cycles after that beat, so it lands
  // up to four cycles after the reset began. Every gap must end the same way.
  localparam int unsigned RX_TO_LIFE_CYCLES = 4;

  task automatic flr_clear_race_one(input string what, input logic [31:0] cc_new, input bit vf,
                                    input logic [31:0] info_expected);
    for (int gap = 0; gap <= 6; gap++) begin
      int unsigned done_before;
      int unsigned clears_before;
      int index;
      string tag;
      string reset_name;
      if (vf) reset_name = "VF disable";
      else reset_name = "FLR";
      tag = $sformatf("%s %0d cycles before the %s", what, gap, reset_name);
      enable(1);
      abort_count[1] = 0;
      done_before = flr_done_count[1];
      clears_before = regs_clear_count[1];
      set_busy(1, 1'b1);
      fork
        begin
          if (gap < RX_TO_LIFE_CYCLES) repeat (RX_TO_LIFE_CYCLES - gap) @(negedge clk);
          cc_write(1, cc_new);
        end
        begin
          if (gap > RX_TO_LIFE_CYCLES) repeat (gap - RX_TO_LIFE_CYCLES) @(negedge clk);
          if (vf) begin
            @(negedge clk);
            reset_seen[1] = 1'b0;
            fn_vf_en[1] = 1'b0;
          end else begin
            flr_pulse(4'b0010);
          end
        end
      join
      repeat (30) @(negedge clk);
      drop_busy_randomly(1, 100);
      finish_reset(1);
      repeat (300) @(negedge clk);

      check(abort_count[1] == 1, $sformatf("%s: %0d ABORTs", tag, abort_count[1]));
      check(flr_done_count[1] == done_before + 1 && regs_clear_count[1] == clears_before + 1,
            $sformatf("%s: FLR done %0d times, registers cleared %0d times", tag,
                      flr_done_count[1] - done_before, regs_clear_count[1] - clears_before));
      check(life_fn_state[1] == FN_OFF && life_fn_csts[1] == '0, $sformatf(
            "%s: state %s and CSTS %04b after the reset", tag, life_fn_state[1].name(),
            life_fn_csts[1]));
      `WAIT_FOR(find_event(1, EV_RESET_DONE) >= 0, 2000, $sformatf("%s: no reset done event", tag))
      index = find_event(1, EV_RESET_DONE);
      check(event_seen[index].info == info_expected, $sformatf(
            "%s: reset done info %0h, expected %0h", tag, event_seen[index].info, info_expected));
      event_seen.delete(index);
      check(find_event(1, EV_RESET_DONE) < 0, $sformatf("%s: second reset done event", tag));
      check(find_event(1, EV_SHUTDOWN) < 0 && find_event(1, EV_FATAL) < 0, $sformatf(
            "%s: shutdown or fatal event", tag));
      if (vf) fn_vf_en[1] = 1'b1;
      cc_cur[1] = '0;
    end
  endtask

  task automatic test_flr_clear_race();
    event_ready_pct = 100;
    flr_clear_race_one("CC.EN = 0", 32'h0046_0000, 1'b0, 32'((1 << CAUSE_CC_EN) | (1 << CAUSE_FLR)));
    flr_clear_race_one("CC.EN = 0", 32'h0046_0000, 1'b1,
                       32'((1 << CAUSE_CC_EN) | (1 << CAUSE_VF_DISABLE)));
    flr_clear_race_one("CC.SHN = 10b", 32'h0046_8001, 1'b0,
                       32'((1 << CAUSE_ABRUPT) | (1 << CAUSE_FLR)));
    flr_clear_race_one("CC.SHN = 01b", 32'h0046_4001, 1'b0, 32'(1 << CAUSE_FLR));
    event_ready_pct = 60;
  endtask

  // CC.EN cleared while the enable still waits for the queue context store runs the reset too
  task automatic test_en_clear_early();
    int unsigned first;
    int index;
    qctx_delay_max = 300;
    aqa_cur[2] = 32'h0003_0003;
    first = qctx_seen.size();
    cc_write(2, 32'h0046_0001);
    `WAIT_FOR(qctx_seen.size() > first, 2000, "no admin pair request for function 2")
    aqa_cur[1] = 32'h0003_0003;
    cc_write(1, 32'h0046_0001);
    cc_write(1, 32'h0046_0000);
    check(qctx_seen.size() == first + 1, "function 1 reached the queue store before its CC.EN = 0");
    finish_reset(1);
    repeat (300) @(negedge clk);
    foreach (qctx_seen[i]) begin
      check(qctx_seen[i].func != 1 || qctx_seen[i].clear, "admin pair set up after CC.EN = 0");
    end
    check(abort_count[1] == 1, $sformatf("%0d ABORTs for CC.EN = 0 during the enable",
                                         abort_count[1]));
    check(life_fn_state[1] == FN_OFF && life_fn_csts[1] == '0, "state after CC.EN = 0 during the enable");
    `WAIT_FOR(find_event(1, EV_RESET_DONE) >= 0, 2000, "no reset done event")
    index = find_event(1, EV_RESET_DONE);
    check(event_seen[index].info == 32'(1 << CAUSE_CC_EN), $sformatf(
          "reset done info %0h after CC.EN = 0 during the enable", event_seen[index].info));
    event_seen.delete(index);
    qctx_delay_max = 20;
  endtask

  // Block reset in the middle of a function reset, then a clean start
  task automatic test_reset_mid();
    reset_dut();
    enable(0);
    enable(1);
    enable(2);
    set_busy(1, 1'b1);
    flr_pulse(4'b0010);
    `WAIT_FOR(abort_count[1] == 1, 50, "no abort")
    repeat ($urandom % 20) @(negedge clk);
    reset_dut();
    for (int f = 0; f < NUM_FUNC; f++) begin
      check(life_fn_state[f] == FN_OFF && life_fn_csts[f] == '0 && life_fn_gen[f] == '0,
            "function state after reset");
    end
    check(
        !life_qctx_req_valid && !life_fw_event_valid && !life_track_abort_valid &&
          fn_flr_done == '0,
        "outputs after reset");
    // The first cycle after reset already takes a configuration event
    enable(1);
    set_busy(1, 1'b1);
    flr_pulse(4'b0010);
    drop_busy_randomly(1, 100);
    finish_reset(1);
    check(flr_done_count[1] == 1, "FLR after the block reset");
  endtask

  // Reset and defaults
  task automatic reset_dut();
    rst_n = 1'b0;
    regs_life_cc_valid = 1'b0;
    regs_life_cc = '0;
    fn_flr_req = '0;
    fn_vf_en = '1;
    fn_bme = '1;
    fw_life_shn_ack_valid = 1'b0;
    fw_life_shn_ack_func = '0;
    arb_fn_busy = '0;
    fetch_fn_busy = '0;
    track_fn_busy = '0;
    prp_fn_busy = '0;
    dma_fn_busy = '0;
    atc_fn_busy = '0;
    cpl_fn_busy = '0;
    fetch_life_fatal_valid = 1'b0;
    fetch_life_fatal_func = '0;
    cpl_life_fatal_valid = 1'b0;
    cpl_life_fatal_func = '0;
    fw_glb_cfg = '0;
    fw_glb_cfg.cap_mpsmax = 4'd4;
    qctx_seen.delete();
    event_seen.delete();
    for (int f = 0; f < NUM_FUNC; f++) begin
      cc_cur[f] = '0;
      aqa_cur[f] = '0;
      reset_seen[f] = 1'b0;
      abort_count[f] = 0;
      abort_done_seen[f] = 1'b0;
      abort_done_cycle[f] = 0;
      flr_done_count[f] = 0;
      regs_clear_count[f] = 0;
      cpl_clear_count[f] = 0;
      cpl_clear_msix_last[f] = 1'b0;
      flr_flag_cycles[f] = 0;
      ctrl_reset_cycles[f] = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    cycle = 0;
    race_rung = 0;
    max_flr_cycles = 0;
    abort_delay_max = 100;
    qctx_delay_max = 20;
    qctx_fail_next = 1'b0;
    event_ready_pct = 60;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    begin
      string seed_text;
      seed = 1;
      if ($value$plusargs("seed=%s", seed_text)) begin
        seed = 17;
        foreach (seed_text[i]) seed = seed * 31 + seed_text[i];
      end
    end
    void'($urandom(seed));
    reset_dut();
    // Sideband levels seen from the first cycle must not look like edges
    repeat (3) @(negedge clk);
    case (test_name)
      "enable": test_enable();
      "cc_clear": test_cc_clear();
      "flr_busy": test_flr_busy(12);
      "shutdown": test_shutdown();
      "shn_race": test_shn_race();
      "cfs": test_cfs();
      "en_held": test_en_held();
      "two_resets": test_two_resets();
      "reset_mid": test_reset_mid();
      "merge": test_merge();
      "flr_flag": test_flr_flag();
      "bme_enable": test_bme_enable();
      "flr_en_race": test_flr_en_race();
      "flr_clear_race": test_flr_clear_race();
      "en_clear_early": test_en_clear_early();
      "all": begin
        test_enable();
        reset_dut();
        test_cc_clear();
        test_flr_busy(6);
        test_shutdown();
        reset_dut();
        test_shn_race();
        reset_dut();
        test_cfs();
        reset_dut();
        test_en_held();
        test_two_resets();
        test_reset_mid();
        test_merge();
        reset_dut();
        test_flr_flag();
        test_flr_en_race();
        reset_dut();
        test_flr_clear_race();
        reset_dut();
        test_en_clear_early();
      end
      default: fail("unknown test");
    endcase
    repeat (20) @(negedge clk);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
