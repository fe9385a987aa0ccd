// Firmware register file unit testbench
module tb_fw_regs;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_POOL = 16;
  localparam int unsigned NUM_TAG = 256;
  localparam int unsigned EVQ_DEPTH = 128;
  localparam int unsigned EVQ_SHARED = EVQ_DEPTH - NUM_FUNC;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_QSCALE = 16'h0004;
  localparam logic [15:0] A_CAP_MQES = 16'h0008;
  localparam logic [15:0] A_CAP_MISC = 16'h000c;
  localparam logic [15:0] A_READ_TIMEOUT = 16'h0010;
  localparam logic [15:0] A_QUARANTINE = 16'h0014;
  localparam logic [15:0] A_TIMEOUT_UNIT = 16'h0018;
  localparam logic [15:0] A_EVQ_STATUS = 16'h0020;
  localparam logic [15:0] A_EVQ_POP = 16'h0024;
  localparam logic [15:0] A_EVQ_INFO = 16'h0028;
  localparam logic [15:0] A_IRQ_EN = 16'h002c;
  localparam logic [15:0] A_RX_DROP = 16'h0030;
  localparam logic [15:0] A_SHN_ACK = 16'h0034;
  localparam logic [15:0] A_ADMIT_WINDOW = 16'h0038;

  logic clk;
  logic rst_n;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic fw_irq;
  logic regs_fw_baddb_valid;
  baddb_t regs_fw_baddb;
  logic arb_fw_baddb_valid;
  baddb_t arb_fw_baddb;
  logic track_fw_event_valid;
  logic track_fw_event_ready;
  fw_event_t track_fw_event;
  logic life_fw_event_valid;
  logic life_fw_event_ready;
  fw_event_t life_fw_event;
  logic rx_fw_drop_valid;
  logic fw_life_shn_ack_valid;
  logic [FUNC_W-1:0] fw_life_shn_ack_func;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;
  glb_cfg_t fw_glb_cfg;
  logic [ADMIT_W-1:0] fw_arb_admit_window;

  bnv_fw_regs #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL),
      .NUM_TAG (NUM_TAG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .fw_irq(fw_irq),
      .regs_fw_baddb_valid(regs_fw_baddb_valid),
      .regs_fw_baddb(regs_fw_baddb),
      .arb_fw_baddb_valid(arb_fw_baddb_valid),
      .arb_fw_baddb(arb_fw_baddb),
      .track_fw_event_valid(track_fw_event_valid),
      .track_fw_event_ready(track_fw_event_ready),
      .track_fw_event(track_fw_event),
      .life_fw_event_valid(life_fw_event_valid),
      .life_fw_event_ready(life_fw_event_ready),
      .life_fw_event(life_fw_event),
      .rx_fw_drop_valid(rx_fw_drop_valid),
      .fw_life_shn_ack_valid(fw_life_shn_ack_valid),
      .fw_life_shn_ack_func(fw_life_shn_ack_func),
      .life_fn_state(life_fn_state),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg),
      .fw_arb_admit_window(fw_arb_admit_window)
  );

  string test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned shn_ack_count;
  logic [FUNC_W-1:0] shn_ack_last;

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

  always @(negedge clk) begin
    if (rst_n && fw_life_shn_ack_valid) begin
      shn_ack_count++;
      shn_ack_last = fw_life_shn_ack_func;
    end
  end

  // APB master
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    int unsigned waited;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    waited = 0;
    forever begin
      #1;
      if (apb_pready) break;
      @(negedge clk);
      waited++;
      if (waited > 16) fail("PREADY never rose");
    end
    rdata = apb_prdata;
    err   = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    apb_access(1'b1, addr, data, rdata, err);
    check(err == expect_err, $sformatf(
          "write %04h: PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    bit err;
    apb_access(1'b0, addr, 32'h0, data, err);
    check(err == expect_err, $sformatf("read %04h: PSLVERR %0b, expected %0b", addr, err, expect_err
          ));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    apb_read(addr, data);
    check(data == expected, $sformatf("read %04h = %08h, expected %08h", addr, data, expected));
  endtask

  function automatic logic [15:0] fn_addr(input int unsigned f, input int unsigned offset);
    return 16'h1000 + 16'(f * 'h40) + 16'(offset);
  endfunction

  // Per-function registers: offset and writable mask
  typedef struct {
    int unsigned offset;
    logic [31:0] mask;
  } fn_reg_t;

  fn_reg_t fn_regs[11] = '{
      '{'h00, 32'h07ff_03ff},
      '{'h04, 32'h0007_000f},
      '{'h08, 32'h00ff_ffff},
      '{'h0c, 32'h0000_0fff},
      '{'h10, 32'hffff_ffff},
      '{'h14, 32'hffff_ffff},
      '{'h18, 32'h0000_077f},
      '{'h1c, 32'h0000_001f},
      '{'h20, 32'h0000_ffff},
      '{'h24, 32'hffff_00ff},
      '{'h30, 32'hffff_ffff}
  };

  // Pack of the exported configuration, as the register map places it
  function automatic logic [31:0] cfg_word(input int unsigned f, input int unsigned offset);
    fn_cfg_t c;
    c = fw_fn_cfg[f];
    case (offset)
      'h00: return {5'd0, c.pool_count, 6'd0, c.pool_base};
      'h04: return {13'd0, c.arb_burst, 12'd0, c.weight};
      'h08: return {8'd0, c.wrr_low, c.wrr_medium, c.wrr_high};
      'h0c: return {20'd0, c.shared_cap};
      'h10: return {c.iops_burst, c.iops_rate};
      'h14: return {c.bw_burst, c.bw_rate};
      'h18: return {21'd0, c.cache_set_log2, 1'b0, c.cache_set_base};
      'h1c: return {27'd0, c.xctx_limit};
      'h20: return {16'd0, c.cmd_timeout};
      'h24: return {c.coal_time, 8'd0, c.coal_count};
      default: return c.coal_disable;
    endcase
  endfunction

  task automatic check_reset_values();
    // Global reset values
    read_expect(A_ID, 32'h424e_5600);
    read_expect(A_QSCALE, 32'd1);
    read_expect(A_CAP_MQES, 32'h0000_ffff);
    read_expect(A_CAP_MISC, 32'h0000_0428);
    read_expect(A_READ_TIMEOUT, 32'd100000);
    read_expect(A_QUARANTINE, 32'd1000000);
    read_expect(A_TIMEOUT_UNIT, 32'd1000);
    read_expect(A_EVQ_STATUS, 32'd0);
    read_expect(A_EVQ_POP, 32'd0);
    read_expect(A_EVQ_INFO, 32'd0);
    read_expect(A_IRQ_EN, 32'd0);
    read_expect(A_RX_DROP, 32'd0);
    read_expect(A_SHN_ACK, 32'd0);
    read_expect(A_ADMIT_WINDOW, 32'd512);
    check(fw_arb_admit_window == 13'd512, "ADMIT_WINDOW reset value export");
    check(
        fw_glb_cfg.quantum_scale == 8'd1 && fw_glb_cfg.cap_mqes == 16'hffff &&
          fw_glb_cfg.cap_mpsmax == 4'd4 && fw_glb_cfg.cap_to == 8'h28 &&
          fw_glb_cfg.read_timeout == 24'd100000 && fw_glb_cfg.quarantine_timeout == 24'd1000000 &&
          fw_glb_cfg.timeout_unit == 10'd1000,
        "global configuration reset values");
    // Per-function reset values
    for (int f = 0; f < NUM_FUNC; f++) begin
      read_expect(fn_addr(f, 'h00), {
                  5'd0, 11'(NUM_POOL / NUM_FUNC), 6'd0, 10'(f * NUM_POOL / NUM_FUNC)});
      read_expect(fn_addr(f, 'h04), 32'h0007_0001);
      read_expect(fn_addr(f, 'h08), 32'h0);
      read_expect(fn_addr(f, 'h0c), 32'((NUM_TAG - 32 * NUM_FUNC) / NUM_FUNC));
      read_expect(fn_addr(f, 'h10), 32'h0);
      read_expect(fn_addr(f, 'h14), 32'h0);
      read_expect(fn_addr(f, 'h18), 32'h0000_0100 | 32'(2 * f));
      read_expect(fn_addr(f, 'h1c), 32'd4);
      read_expect(fn_addr(f, 'h20), 32'h0);
      read_expect(fn_addr(f, 'h24), 32'h0);
      read_expect(fn_addr(f, 'h28), 32'h0);
      read_expect(fn_addr(f, 'h2c), 32'h0);
      read_expect(fn_addr(f, 'h30), 32'h0);
      for (int r = 0; r < 11; r++) begin
        check(cfg_word(f, fn_regs[r].offset) == (cfg_word(f, fn_regs[r].offset) & fn_regs[r].mask),
              "exported configuration outside its field");
      end
    end
  endtask

  task automatic test_apb_map();
    logic [31:0] data;
    logic [31:0] value;
    check_reset_values();
    // Global read and write
    value = $urandom;
    apb_write(A_QSCALE, value);
    read_expect(A_QSCALE, value & 32'hff);
    check(fw_glb_cfg.quantum_scale == value[7:0], "QSCALE export");
    value = $urandom;
    apb_write(A_CAP_MQES, value);
    read_expect(A_CAP_MQES, value & 32'hffff);
    check(fw_glb_cfg.cap_mqes == value[15:0], "CAP_MQES export");
    value = $urandom;
    apb_write(A_CAP_MISC, value);
    read_expect(A_CAP_MISC, value & 32'hfff);
    check(fw_glb_cfg.cap_mpsmax == value[11:8] && fw_glb_cfg.cap_to == value[7:0],
          "CAP_MISC export");
    value = $urandom;
    apb_write(A_READ_TIMEOUT, value);
    read_expect(A_READ_TIMEOUT, value & 32'hff_ffff);
    check(fw_glb_cfg.read_timeout == value[23:0], "READ_TIMEOUT export");
    value = $urandom;
    apb_write(A_QUARANTINE, value);
    read_expect(A_QUARANTINE, value & 32'hff_ffff);
    check(fw_glb_cfg.quarantine_timeout == value[23:0], "QUARANTINE_TIMEOUT export");
    value = $urandom;
    apb_write(A_TIMEOUT_UNIT, value);
    read_expect(A_TIMEOUT_UNIT, value & 32'h3ff);
    check(fw_glb_cfg.timeout_unit == value[9:0], "TIMEOUT_UNIT export");
    value = $urandom;
    apb_write(A_ADMIT_WINDOW, value);
    read_expect(A_ADMIT_WINDOW, value & 32'h1fff);
    check(fw_arb_admit_window == value[12:0], "ADMIT_WINDOW export");
    apb_write(A_ADMIT_WINDOW, 32'h0);
    read_expect(A_ADMIT_WINDOW, 32'h0);
    check(fw_arb_admit_window == 13'd0, "ADMIT_WINDOW off");
    // Read-only registers ignore writes without an error
    apb_write(A_ID, 32'hffff_ffff);
    read_expect(A_ID, 32'h424e_5600);
    apb_write(A_EVQ_STATUS, 32'hffff_ffff);
    read_expect(A_EVQ_STATUS, 32'h0);
    apb_write(A_RX_DROP, 32'h1234);
    read_expect(A_RX_DROP, 32'h0);
    // Per-function read and write, checked against the exported fields
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int r = 0; r < 11; r++) begin
        value = $urandom;
        apb_write(fn_addr(f, fn_regs[r].offset), value);
        read_expect(fn_addr(f, fn_regs[r].offset), value & fn_regs[r].mask);
        check(cfg_word(f, fn_regs[r].offset) == (value & fn_regs[r].mask), $sformatf(
              "function %0d register %02h export", f, fn_regs[r].offset));
      end
    end
    // POOL is writable only while the function is disabled
    life_fn_state[2] = FN_RUN;
    apb_read(fn_addr(2, 'h00), value);
    apb_write(fn_addr(2, 'h00), ~value);
    read_expect(fn_addr(2, 'h00), value);
    life_fn_state[2] = FN_RESET;
    apb_write(fn_addr(2, 'h00), ~value);
    read_expect(fn_addr(2, 'h00), value);
    life_fn_state[2] = FN_OFF;
    apb_write(fn_addr(2, 'h00), 32'h0003_0005);
    read_expect(fn_addr(2, 'h00), 32'h0003_0005);
    check(fw_fn_cfg[2].pool_base == 10'd5 && fw_fn_cfg[2].pool_count == 11'd3, "POOL export");
    // Unmapped addresses
    apb_read(16'h001c, data, 1'b1);
    check(data == 0, "unmapped read must return zero");
    apb_write(16'h001c, 32'h1, 1'b1);
    apb_read(16'h003c, data, 1'b1);
    apb_read(16'h0ffc, data, 1'b1);
    apb_read(16'h0006, data, 1'b1);
    apb_read(fn_addr(1, 'h34), data, 1'b1);
    apb_read(fn_addr(1, 'h3c), data, 1'b1);
    apb_read(fn_addr(NUM_FUNC, 'h00), data, 1'b1);
    apb_write(fn_addr(NUM_FUNC, 'h04), 32'h5, 1'b1);
    apb_read(16'h2000, data, 1'b1);
    apb_read(16'hfffc, data, 1'b1);
    // Shutdown acknowledge
    shn_ack_count = 0;
    apb_write(A_SHN_ACK, 32'h3);
    repeat (2) @(negedge clk);
    check(shn_ack_count == 1 && shn_ack_last == 6'd3, "SHN_ACK write must pulse once");
  endtask

  task automatic test_rx_drop();
    int unsigned drops;
    drops = 0;
    for (int i = 0; i < 300; i++) begin
      rx_fw_drop_valid = ($urandom % 3) != 0;
      if (rx_fw_drop_valid) drops++;
      @(negedge clk);
    end
    rx_fw_drop_valid = 1'b0;
    read_expect(A_RX_DROP, drops);
  endtask

  // Event sources
  task automatic push_track(input int unsigned f, input fw_event_code_e code,
                            input logic [31:0] info);
    track_fw_event_valid = 1'b1;
    track_fw_event.code  = code;
    track_fw_event.func  = FUNC_W'(f);
    track_fw_event.info  = info;
    forever begin
      #1;
      if (track_fw_event_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    track_fw_event_valid = 1'b0;
  endtask

  task automatic push_life(input int unsigned f, input fw_event_code_e code,
                           input logic [31:0] info);
    life_fw_event_valid = 1'b1;
    life_fw_event.code  = code;
    life_fw_event.func  = FUNC_W'(f);
    life_fw_event.info  = info;
    forever begin
      #1;
      if (life_fw_event_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    life_fw_event_valid = 1'b0;
  endtask

  task automatic pop(output bit valid, output int unsigned f, output int unsigned code,
                     output logic [31:0] info);
    logic [31:0] data;
    apb_read(A_EVQ_POP, data);
    valid = data[31];
    f = 32'(data[21:16]);
    code = 32'(data[3:0]);
    apb_read(A_EVQ_INFO, info);
    check(data[30:22] == 0 && data[15:4] == 0, "EVQ_POP reserved bits");
  endtask

  task automatic test_evq_reserved();
    int unsigned count_fn[NUM_FUNC];
    int unsigned baddb_events;
    int unsigned next_timeout_info;
    logic [31:0] data;
    bit valid;
    int unsigned f;
    int unsigned code;
    logic [31:0] info;

    apb_write(A_IRQ_EN, 32'h1);
    check(!fw_irq, "interrupt with an empty queue");

    // Function 1 floods invalid doorbells from both sources and timeouts from the tracker
    fork
      begin
        for (int i = 0; i < 600; i++) begin
          regs_fw_baddb_valid = 1'b1;
          regs_fw_baddb.func = 6'd1;
          regs_fw_baddb.reason = BADDB_RANGE;
          regs_fw_baddb.is_cq = 1'b0;
          regs_fw_baddb.host_qid = 16'd3;
          regs_fw_baddb.value = 16'(100 + i);
          arb_fw_baddb_valid = 1'b1;
          arb_fw_baddb.func = 6'd1;
          arb_fw_baddb.reason = BADDB_PASSES_HEAD;
          arb_fw_baddb.is_cq = 1'b1;
          arb_fw_baddb.host_qid = 16'd2;
          arb_fw_baddb.value = 16'(900 + i);
          @(negedge clk);
        end
        regs_fw_baddb_valid = 1'b0;
        arb_fw_baddb_valid  = 1'b0;
      end
      begin
        for (int i = 0; i < 300; i++) push_track(1, EV_TIMEOUT, 32'(i));
      end
    join
    read_expect(fn_addr(1, 'h28), {16'd3, 16'd100});
    read_expect(fn_addr(1, 'h2c), 32'h0000_0105);
    read_expect(A_EVQ_STATUS, 1 + EVQ_SHARED);
    check(fw_irq, "interrupt with events queued");

    // Other functions still get their events in
    push_track(2, EV_TIMEOUT, 32'h0abc);
    push_life(3, EV_SHUTDOWN, 32'h0);
    read_expect(A_EVQ_STATUS, 3 + EVQ_SHARED);
    push_track(1, EV_TIMEOUT, 32'hdead);
    push_life(0, EV_FATAL, 32'h20);
    read_expect(A_EVQ_STATUS, EVQ_DEPTH);
    push_life(0, EV_RESET_DONE, 32'h1);
    read_expect(A_EVQ_STATUS, EVQ_DEPTH);
    read_expect(fn_addr(0, 'h2c), 32'h0000_0100);
    read_expect(fn_addr(2, 'h2c), 32'h0000_0000);

    // Drain and check what arrived
    for (int i = 0; i < NUM_FUNC; i++) count_fn[i] = 0;
    baddb_events = 0;
    next_timeout_info = 0;
    for (int i = 0; i < EVQ_DEPTH; i++) begin
      pop(valid, f, code, info);
      check(valid, "queue ran dry early");
      count_fn[f]++;
      if (f == 1 && code == 32'(EV_BAD_DOORBELL)) begin
        baddb_events++;
        check(info[1:0] == BADDB_RANGE, "bad doorbell event reason");
      end else if (f == 1) begin
        check(code == 32'(EV_TIMEOUT) && info == next_timeout_info,
              "function 1 timeouts out of order");
        next_timeout_info++;
      end else if (f == 2) begin
        check(code == 32'(EV_TIMEOUT) && info == 32'h0abc, "function 2 timeout event");
      end else if (f == 3) begin
        check(code == 32'(EV_SHUTDOWN), "function 3 shutdown event");
      end else begin
        check(code == 32'(EV_FATAL) && info == 32'h20, "function 0 event");
      end
    end
    check(baddb_events == 1, "a doorbell flood must raise exactly one event");
    check(count_fn[1] == 1 + EVQ_SHARED && count_fn[0] == 1 && count_fn[2] == 1 && count_fn[3] == 1,
          "event counts per function");
    pop(valid, f, code, info);
    check(!valid, "queue must be empty");
    read_expect(A_EVQ_STATUS, 0);
    check(!fw_irq, "interrupt after the queue drained");

    // Clearing the flags rearms the record
    apb_write(fn_addr(1, 'h2c), 32'h0000_0101);
    read_expect(fn_addr(1, 'h2c), 32'h0000_0004);
    @(negedge clk);
    arb_fw_baddb_valid = 1'b1;
    arb_fw_baddb.func = 6'd1;
    arb_fw_baddb.reason = BADDB_PASSES_HEAD;
    arb_fw_baddb.is_cq = 1'b1;
    arb_fw_baddb.host_qid = 16'd2;
    arb_fw_baddb.value = 16'd77;
    @(negedge clk);
    arb_fw_baddb_valid = 1'b0;
    repeat (3) @(negedge clk);
    read_expect(fn_addr(1, 'h28), {16'd2, 16'd77});
    read_expect(fn_addr(1, 'h2c), 32'h0000_000b);
    pop(valid, f, code, info);
    check(valid && f == 1 && code == 32'(EV_BAD_DOORBELL) && info == 32'(BADDB_PASSES_HEAD),
          "rearmed bad doorbell event");

    // Both sources in one cycle for different functions
    @(negedge clk);
    regs_fw_baddb_valid = 1'b1;
    regs_fw_baddb.func = 6'd0;
    regs_fw_baddb.reason = BADDB_NO_QUEUE;
    regs_fw_baddb.is_cq = 1'b1;
    regs_fw_baddb.host_qid = 16'd9;
    regs_fw_baddb.value = 16'd5;
    arb_fw_baddb_valid = 1'b1;
    arb_fw_baddb.func = 6'd2;
    arb_fw_baddb.reason = BADDB_PASSES_HEAD;
    arb_fw_baddb.is_cq = 1'b0;
    arb_fw_baddb.host_qid = 16'd1;
    arb_fw_baddb.value = 16'd6;
    @(negedge clk);
    regs_fw_baddb_valid = 1'b0;
    arb_fw_baddb_valid  = 1'b0;
    repeat (4) @(negedge clk);
    read_expect(fn_addr(0, 'h28), {16'd9, 16'd5});
    read_expect(fn_addr(0, 'h2c), 32'h0000_0103);
    read_expect(fn_addr(2, 'h28), {16'd1, 16'd6});
    read_expect(fn_addr(2, 'h2c), 32'h0000_0009);
    read_expect(A_EVQ_STATUS, 2);
    apb_write(fn_addr(0, 'h2c), 32'h0000_0100);
    read_expect(fn_addr(0, 'h2c), 32'h0000_0003);
    apb_write(A_IRQ_EN, 32'h0);
    check(!fw_irq, "interrupt disabled");
  endtask

  // Reset in the middle of an event flood and configuration traffic
  task automatic test_reset_mid();
    apb_write(A_QSCALE, 32'h5);
    apb_write(A_ADMIT_WINDOW, 32'h7);
    apb_write(fn_addr(1, 'h04), 32'h0003_0008);
    apb_write(A_IRQ_EN, 32'h1);
    fork
      begin
        forever begin
          regs_fw_baddb_valid = 1'b1;
          regs_fw_baddb.func  = 6'd2;
          regs_fw_baddb.value = 16'($urandom);
          @(negedge clk);
        end
      end
      begin
        for (int i = 0; i < 1000; i++) push_track(3, EV_TIMEOUT, 32'(i));
      end
    join_none
    repeat (60) @(negedge clk);
    check(fw_irq, "events queued before the reset");
    rst_n = 1'b0;
    @(negedge clk);
    disable fork;
    regs_fw_baddb_valid  = 1'b0;
    track_fw_event_valid = 1'b0;
    repeat (2) @(negedge clk);
    check(!apb_pready && !track_fw_event_ready && !life_fw_event_ready && !fw_irq,
          "outputs in reset");
    rst_n = 1'b1;
    // First cycle after reset
    check_reset_values();
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    regs_fw_baddb_valid = 1'b0;
    regs_fw_baddb = '0;
    arb_fw_baddb_valid = 1'b0;
    arb_fw_baddb = '0;
    track_fw_event_valid = 1'b0;
    track_fw_event = '0;
    life_fw_event_valid = 1'b0;
    life_fw_event = '0;
    rx_fw_drop_valid = 1'b0;
    life_fn_state = '{default: FN_OFF};
    repeat (3) @(negedge clk);
    check(!apb_pready && !track_fw_event_ready && !life_fw_event_ready,
          "ready outputs must be low in reset");
    rst_n = 1'b1;
  endtask

  initial begin
    cycle = 0;
    shn_ack_count = 0;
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
    if (test_name == "reset_power_up") begin
      // Reset low from the start, so no falling edge reaches the flops, and the ready flop
      // holding a power-up value of 1. The first clock edge in reset clears it.
      rst_n = 1'b0;
      #1;
      force dut.apb_ready_q = 1'b1;
      #1;
      release dut.apb_ready_q;
      @(posedge clk);
      #1;
      check(!apb_pready && !track_fw_event_ready && !life_fw_event_ready,
            "ready outputs high in reset after the first clock edge");
    end
    reset_dut();
    // The first cycle after reset already starts a transfer
    read_expect(A_ID, 32'h424e_5600);
    case (test_name)
      "apb_map": test_apb_map();
      "rx_drop": test_rx_drop();
      "evq_reserved": test_evq_reserved();
      "reset_mid": test_reset_mid();
      "reset_power_up": test_reset_mid();
      "all": begin
        test_apb_map();
        reset_dut();
        test_rx_drop();
        test_evq_reserved();
        test_reset_mid();
      end
      default: fail("unknown test");
    endcase
    repeat (10) @(negedge clk);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
