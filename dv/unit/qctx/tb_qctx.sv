// Queue context store unit testbench
module tb_qctx;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_POOL = 16;
  localparam int unsigned NUM_Q = NUM_FUNC + NUM_POOL;
  localparam int unsigned POOL_COUNT = NUM_POOL / NUM_FUNC;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam logic [15:0] MQES = 16'd1023;

  logic clk;
  logic rst_n;

  logic life_qctx_req_valid;
  logic life_qctx_req_ready;
  life_q_req_t life_qctx_req;
  logic qctx_life_done_valid;
  logic qctx_life_done_ok;
  logic track_qctx_cmd_valid;
  logic track_qctx_cmd_ready;
  qcmd_t track_qctx_cmd;
  logic qctx_track_rsp_valid;
  logic qctx_track_rsp_ready;
  qcmd_rsp_t qctx_track_rsp;
  logic qctx_init_valid;
  q_init_t qctx_init;
  logic regs_qctx_init_done;
  logic arb_qctx_init_done;
  logic fetch_qctx_init_done;
  logic cpl_qctx_init_done;
  logic qctx_track_sqabort_valid;
  logic [QID_W-1:0] qctx_track_sqabort_sqid;
  logic track_qctx_sqabort_done_valid;
  logic [NUM_FUNC-1:0][31:0] regs_fn_cc;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;
  glb_cfg_t fw_glb_cfg;

  bnv_qctx #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .life_qctx_req_valid(life_qctx_req_valid),
      .life_qctx_req_ready(life_qctx_req_ready),
      .life_qctx_req_pend(1'b0),
      .life_qctx_req(life_qctx_req),
      .qctx_life_done_valid(qctx_life_done_valid),
      .qctx_life_done_ok(qctx_life_done_ok),
      .track_qctx_cmd_valid(track_qctx_cmd_valid),
      .track_qctx_cmd_ready(track_qctx_cmd_ready),
      .track_qctx_cmd(track_qctx_cmd),
      .qctx_track_rsp_valid(qctx_track_rsp_valid),
      .qctx_track_rsp_ready(qctx_track_rsp_ready),
      .qctx_track_rsp(qctx_track_rsp),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .regs_qctx_init_done(regs_qctx_init_done),
      .arb_qctx_init_done(arb_qctx_init_done),
      .fetch_qctx_init_done(fetch_qctx_init_done),
      .cpl_qctx_init_done(cpl_qctx_init_done),
      .qctx_track_sqabort_valid(qctx_track_sqabort_valid),
      .qctx_track_sqabort_sqid(qctx_track_sqabort_sqid),
      .track_qctx_sqabort_done_valid(track_qctx_sqabort_done_valid),
      .regs_fn_cc(regs_fn_cc),
      .life_fn_gen(life_fn_gen),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg)
  );

  string test_name;
  int unsigned seed;
  int unsigned errors;
  int unsigned cycle;
  int unsigned max_done_delay;
  int unsigned status_count[logic [STATUS_W-1:0]];
  logic [TAG_W-1:0] next_tag;

  // Reference model of queue existence, per function and host queue number
  bit sq_exists[NUM_FUNC][POOL_COUNT+1];
  bit cq_exists[NUM_FUNC][POOL_COUNT+1];
  int unsigned sq_cq[NUM_FUNC][POOL_COUNT+1];
  int unsigned cq_refs[NUM_FUNC][POOL_COUNT+1];
  bit admin_exists[NUM_FUNC];

  // Observed init events and abort requests
  q_init_t seen_init[$];
  int unsigned seen_sqabort[$];
  int unsigned init_outstanding;
  int unsigned done_pending[4];
  int unsigned sqabort_delay;
  bit sqabort_waiting;
  bit init_open;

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
    if (!ok) begin
      errors++;
      fail(what);
    end
  endtask

  // Watchdog
  initial begin
    wait (cycle > WATCHDOG_CYCLES);
    fail("watchdog expired");
  end

  // Owners: each acknowledges every init once after its own random delay
  initial begin
    regs_qctx_init_done = 1'b0;
    arb_qctx_init_done = 1'b0;
    fetch_qctx_init_done = 1'b0;
    cpl_qctx_init_done = 1'b0;
    init_open = 1'b0;
    forever begin
      @(negedge clk);
      regs_qctx_init_done  = 1'b0;
      arb_qctx_init_done   = 1'b0;
      fetch_qctx_init_done = 1'b0;
      cpl_qctx_init_done   = 1'b0;
      if (!rst_n) begin
        init_open = 1'b0;
        for (int i = 0; i < 4; i++) done_pending[i] = 0;
      end else if (qctx_init_valid) begin
        if (init_open) fail("init event sent before every owner acknowledged the last one");
        seen_init.push_back(qctx_init);
        init_open = 1'b1;
        for (int i = 0; i < 4; i++) begin
          done_pending[i] = 1 + (($urandom % (max_done_delay + 1)));
        end
      end else if (init_open) begin
        for (int i = 0; i < 4; i++) begin
          if (done_pending[i] != 0) begin
            done_pending[i]--;
            if (done_pending[i] == 0) begin
              case (i)
                0: regs_qctx_init_done = 1'b1;
                1: arb_qctx_init_done = 1'b1;
                2: fetch_qctx_init_done = 1'b1;
                default: cpl_qctx_init_done = 1'b1;
              endcase
            end
          end
        end
        if (done_pending[0] == 0 && done_pending[1] == 0 && done_pending[2] == 0 &&
            done_pending[3] == 0) begin
          init_open = 1'b0;
        end
      end
    end
  end

  // Tracker: SQ abort finishes after a random delay
  initial begin
    track_qctx_sqabort_done_valid = 1'b0;
    sqabort_waiting = 1'b0;
    forever begin
      @(negedge clk);
      track_qctx_sqabort_done_valid = 1'b0;
      if (!rst_n) begin
        sqabort_waiting = 1'b0;
      end else if (qctx_track_sqabort_valid) begin
        if (init_open) fail("SQ abort requested before every owner acknowledged the delete");
        if (sqabort_waiting) fail("second SQ abort while one is open");
        seen_sqabort.push_back(32'(qctx_track_sqabort_sqid));
        sqabort_waiting = 1'b1;
        sqabort_delay   = 1 + ($urandom % 40);
      end else if (sqabort_waiting) begin
        sqabort_delay--;
        if (sqabort_delay == 0) begin
          track_qctx_sqabort_done_valid = 1'b1;
          sqabort_waiting = 1'b0;
        end
      end
    end
  end

  function automatic int unsigned global_qid(input int unsigned f, input int unsigned q);
    if (q == 0) return f;
    return NUM_FUNC + 32'(fw_fn_cfg[f].pool_base) + q - 1;
  endfunction

  function automatic logic [SQE_W-1:0] make_sqe(input logic [7:0] opcode, input logic [15:0] cid,
                                                input logic [63:0] prp1, input logic [31:0] cdw10,
                                                input logic [31:0] cdw11);
    logic [SQE_W-1:0] sqe;
    sqe = '0;
    sqe[7:0] = opcode;
    sqe[31:16] = cid;
    sqe[255:192] = prp1;
    sqe[351:320] = cdw10;
    sqe[383:352] = cdw11;
    return sqe;
  endfunction

  // Expected status from the command rules, in their order
  function automatic logic [STATUS_W-1:0] expect_status(input int unsigned f,
                                                        input logic [SQE_W-1:0] sqe);
    logic [7:0] opc;
    int unsigned qid;
    int unsigned qsize;
    int unsigned cqid;
    logic [31:0] cdw11;
    logic [63:0] prp1;
    int unsigned count;
    opc   = sqe[7:0];
    prp1  = sqe[255:192];
    qid   = 32'(sqe[335:320]);
    qsize = 32'(sqe[351:336]);
    cdw11 = sqe[383:352];
    cqid  = 32'(cdw11[31:16]);
    count = 32'(fw_fn_cfg[f].pool_count);
    case (opc)
      OPC_CREATE_CQ: begin
        if (qid == 0 || qid > count || cq_exists[f][qid]) return ST_INVALID_QID;
        if (qsize == 0 || qsize > 32'(MQES)) return ST_INVALID_QSIZE;
        if (!cdw11[0]) return ST_INVALID_FIELD;
        if (cdw11[1] && cdw11[31:16] >= 32) return ST_INVALID_VECTOR;
        if (prp1[11:0] != 0 || regs_fn_cc[f][23:20] != 4) return ST_INVALID_FIELD;
        return ST_SUCCESS;
      end
      OPC_CREATE_SQ: begin
        if (qid == 0 || qid > count || sq_exists[f][qid]) return ST_INVALID_QID;
        if (qsize == 0 || qsize > 32'(MQES)) return ST_INVALID_QSIZE;
        if (!cdw11[0]) return ST_INVALID_FIELD;
        if (cqid == 0 || cqid > count || !cq_exists[f][cqid]) begin
          return ST_CQ_INVALID;
        end
        if (prp1[11:0] != 0 || regs_fn_cc[f][19:16] != 6) return ST_INVALID_FIELD;
        return ST_SUCCESS;
      end
      OPC_DELETE_SQ: begin
        if (qid == 0 || qid > count || !sq_exists[f][qid]) return ST_INVALID_QID;
        return ST_SUCCESS;
      end
      OPC_DELETE_CQ: begin
        if (qid == 0 || qid > count || !cq_exists[f][qid]) return ST_INVALID_QID;
        if (cq_refs[f][qid] != 0) return ST_INVALID_QDELETION;
        return ST_SUCCESS;
      end
      default: return ST_INVALID_OPCODE;
    endcase
  endfunction

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // Issue one admin command and check its answer and side effects against the model
  task automatic run_cmd(input int unsigned f, input logic [SQE_W-1:0] sqe, input bit stale = 1'b0);
    logic [STATUS_W-1:0] expected;
    logic [TAG_W-1:0] tag;
    logic [7:0] opc;
    int unsigned qid;
    int unsigned cqid;
    logic [31:0] cdw11;
    q_init_t init;
    int unsigned waited;
    opc = sqe[7:0];
    qid = 32'(sqe[335:320]);
    cdw11 = sqe[383:352];
    cqid = 32'(cdw11[31:16]);
    expected = stale ? ST_ABORT_REQUESTED : expect_status(f, sqe);
    if (status_count.exists(expected)) status_count[expected]++;
    else status_count[expected] = 1;
    tag = next_tag;
    next_tag = next_tag + 1;
    seen_init.delete();
    seen_sqabort.delete();

    track_qctx_cmd.tag   = tag;
    track_qctx_cmd.func  = FUNC_W'(f);
    track_qctx_cmd.gen   = stale ? life_fn_gen[f] - 1 : life_fn_gen[f];
    track_qctx_cmd.sqe   = sqe;
    track_qctx_cmd_valid = 1'b1;
    // Ready follows valid in the same cycle, so look after it settles
    forever begin
      #1;
      if (track_qctx_cmd_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    track_qctx_cmd_valid = 1'b0;
    track_qctx_cmd = '0;

    waited = 0;
    while (!qctx_track_rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 5000) fail("no response to an admin command");
    end
    // Hold the response a few cycles to exercise ready
    wait_cycles($urandom % 3);
    check(qctx_track_rsp.tag == tag, "response tag differs from the command tag");
    if (qctx_track_rsp.status != expected) begin
      fail($sformatf(
           "opcode %0h func %0d qid %0d: status %0h, expected %0h",
           opc,
           f,
           qid,
           qctx_track_rsp.status,
           expected
           ));
    end
    qctx_track_rsp_ready = 1'b1;
    @(negedge clk);
    qctx_track_rsp_ready = 1'b0;
    check(!qctx_track_rsp_valid, "response still valid after it was taken");

    // Side effects
    if (expected != ST_SUCCESS) begin
      check(seen_init.size() == 0, "a failed command sent an init event");
      check(seen_sqabort.size() == 0, "a failed command requested an SQ abort");
      return;
    end
    check(seen_init.size() == 1, $sformatf("expected one init event, saw %0d", seen_init.size()));
    init = seen_init[0];
    check(init.qid == QID_W'(global_qid(f, qid)), "init event names the wrong global queue");
    check(init.func == FUNC_W'(f), "init event names the wrong function");
    check(init.host_qid == 16'(qid), "init event carries the wrong host queue ID");
    case (opc)
      OPC_CREATE_CQ: begin
        check(!init.del && init.is_cq, "create CQ init kind");
        check(init.size == sqe[351:336], "create CQ init size");
        check(init.base == sqe[255:192], "create CQ init base");
        check(init.ien == cdw11[1], "create CQ init IEN");
        if (cdw11[1]) check(init.vector == VEC_W'(cdw11[31:16]), "create CQ init vector");
        cq_exists[f][qid] = 1'b1;
        cq_refs[f][qid]   = 0;
      end
      OPC_CREATE_SQ: begin
        check(!init.del && !init.is_cq, "create SQ init kind");
        check(init.size == sqe[351:336], "create SQ init size");
        check(init.base == sqe[255:192], "create SQ init base");
        check(init.cqid == QID_W'(global_qid(f, cqid)), "create SQ init CQ binding");
        check(init.prio == prio_e'(cdw11[2:1]), "create SQ init priority");
        sq_exists[f][qid] = 1'b1;
        sq_cq[f][qid] = cqid;
        cq_refs[f][cqid]++;
      end
      OPC_DELETE_SQ: begin
        check(init.del && !init.is_cq, "delete SQ init kind");
        check(seen_sqabort.size() == 1, "delete SQ must request exactly one SQ abort");
        check(seen_sqabort[0] == global_qid(f, qid), "SQ abort names the wrong global SQ");
        sq_exists[f][qid] = 1'b0;
        cq_refs[f][sq_cq[f][qid]]--;
      end
      default: begin
        check(init.del && init.is_cq, "delete CQ init kind");
        cq_exists[f][qid] = 1'b0;
      end
    endcase
    if (opc != OPC_DELETE_SQ) check(seen_sqabort.size() == 0, "unexpected SQ abort");
  endtask

  // Test steps are queued first and run from one place, which keeps the build small
  typedef enum logic [3:0] {
    STEP_CMD,
    STEP_STALE_CMD,
    STEP_LIFE_SETUP,
    STEP_LIFE_CLEAR,
    STEP_LIFE_TOGGLE,
    STEP_SET_CC,
    STEP_BUMP_GEN,
    STEP_RESET_MID,
    STEP_IDLE
  } step_kind_e;

  typedef struct {
    step_kind_e kind;
    int unsigned func;
    logic [SQE_W-1:0] sqe;
    logic [31:0] value;
  } step_t;

  step_t steps[$];

  function automatic void add_step(input step_kind_e kind, input int unsigned f,
                                   input logic [SQE_W-1:0] sqe = '0, input logic [31:0] value = 0);
    step_t step;
    step.kind  = kind;
    step.func  = f;
    step.sqe   = sqe;
    step.value = value;
    steps.push_back(step);
  endfunction

  function automatic void create_cq(
      input int unsigned f, input int unsigned qid, input int unsigned qsize = 63, input bit pc = 1,
      input bit ien = 1, input int unsigned iv = 1, input logic [63:0] prp1 = 64'h1_0000);
    add_step(STEP_CMD, f, make_sqe(
             OPC_CREATE_CQ, 16'h10, prp1, {16'(qsize), 16'(qid)}, {16'(iv), 14'd0, ien, pc}));
  endfunction

  function automatic void create_sq(input int unsigned f, input int unsigned qid,
                                    input int unsigned cqid, input int unsigned qsize = 63,
                                    input bit pc = 1, input int unsigned prio = 2,
                                    input logic [63:0] prp1 = 64'h2_0000);
    add_step(STEP_CMD, f, make_sqe(
             OPC_CREATE_SQ, 16'h11, prp1, {16'(qsize), 16'(qid)}, {16'(cqid), 13'd0, 2'(prio), pc}
             ));
  endfunction

  function automatic void delete_sq(input int unsigned f, input int unsigned qid);
    add_step(STEP_CMD, f, make_sqe(OPC_DELETE_SQ, 16'h12, 64'h0, {16'd0, 16'(qid)}, 32'd0));
  endfunction

  function automatic void delete_cq(input int unsigned f, input int unsigned qid);
    add_step(STEP_CMD, f, make_sqe(OPC_DELETE_CQ, 16'h13, 64'h0, {16'd0, 16'(qid)}, 32'd0));
  endfunction

  // Life request: admin pair setup or clear of one function
  task automatic life_request(input int unsigned f, input bit clear, input int unsigned asqs = 31,
                              input int unsigned acqs = 31);
    int unsigned waited;
    bit expect_sq[NUM_Q];
    bit expect_cq[NUM_Q];
    int unsigned expect_count;
    seen_init.delete();
    expect_count = 0;
    for (int i = 0; i < NUM_Q; i++) begin
      expect_sq[i] = 1'b0;
      expect_cq[i] = 1'b0;
    end
    if (clear) begin
      if (admin_exists[f]) begin
        expect_sq[f] = 1'b1;
        expect_cq[f] = 1'b1;
        expect_count += 2;
      end
      for (int q = 1; q <= POOL_COUNT; q++) begin
        if (sq_exists[f][q]) begin
          expect_sq[global_qid(f, q)] = 1'b1;
          expect_count++;
        end
        if (cq_exists[f][q]) begin
          expect_cq[global_qid(f, q)] = 1'b1;
          expect_count++;
        end
      end
    end
    life_qctx_req.clear = clear;
    life_qctx_req.func  = FUNC_W'(f);
    life_qctx_req.asqs  = 12'(asqs);
    life_qctx_req.acqs  = 12'(acqs);
    life_qctx_req.asq   = 64'h8000_0000 + 64'(f) * 64'h1000;
    life_qctx_req.acq   = 64'h9000_0000 + 64'(f) * 64'h1000;
    life_qctx_req_valid = 1'b1;
    forever begin
      #1;
      if (life_qctx_req_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    life_qctx_req_valid = 1'b0;
    waited = 0;
    while (!qctx_life_done_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 20000) fail("no done for a life request");
    end
    check(qctx_life_done_ok, "life request answered with done_ok clear");
    @(negedge clk);
    check(!qctx_life_done_valid, "life done is not a one-cycle pulse");
    if (!clear) begin
      check(seen_init.size() == 2, "admin setup must send two init events");
      check(!seen_init[0].del && seen_init[0].is_cq && seen_init[0].qid == QID_W'(f),
            "admin CQ init first");
      check(seen_init[0].size == 16'(acqs) && seen_init[0].base == life_qctx_req.acq,
            "admin CQ size and base");
      check(!seen_init[1].del && !seen_init[1].is_cq && seen_init[1].qid == QID_W'(f),
            "admin SQ init second");
      check(seen_init[1].size == 16'(asqs) && seen_init[1].base == life_qctx_req.asq,
            "admin SQ size and base");
      check(seen_init[1].cqid == QID_W'(f), "admin SQ bound to the admin CQ");
      admin_exists[f] = 1'b1;
    end else begin
      check(seen_init.size() == expect_count, $sformatf(
            "clear sent %0d init events, expected %0d", seen_init.size(), expect_count));
      foreach (seen_init[i]) begin
        check(seen_init[i].del, "clear sent a create event");
        check(seen_init[i].func == FUNC_W'(f), "clear touched another function");
        if (seen_init[i].is_cq) begin
          check(expect_cq[32'(seen_init[i].qid)], "clear deleted an unexpected CQ");
          expect_cq[32'(seen_init[i].qid)] = 1'b0;
        end else begin
          check(expect_sq[32'(seen_init[i].qid)], "clear deleted an unexpected SQ");
          expect_sq[32'(seen_init[i].qid)] = 1'b0;
        end
      end
      admin_exists[f] = 1'b0;
      for (int q = 0; q <= POOL_COUNT; q++) begin
        sq_exists[f][q] = 1'b0;
        cq_exists[f][q] = 1'b0;
        cq_refs[f][q]   = 0;
      end
    end
  endtask

  // Tests
  function automatic void test_status_codes();
    // Create CQ
    create_cq(0, 0);
    create_cq(0, POOL_COUNT + 1);
    create_cq(0, 1, 0);
    create_cq(0, 1, 32'(MQES) + 1);
    create_cq(0, 1, 63, 0);
    create_cq(0, 1, 63, 1, 1, 32);
    create_cq(0, 1, 63, 1, 0, 40);
    create_cq(0, 2, 63, 1, 1, 31, 64'h1_0800);
    add_step(STEP_SET_CC, 0, '0, 32'h0056_0001);
    create_cq(0, 3);
    add_step(STEP_SET_CC, 0, '0, 32'h0046_0001);
    create_cq(0, 1);
    create_cq(0, 3);
    // Order: QID is checked before size, size before PC
    create_cq(0, 1, 0, 0);
    create_cq(0, 4, 0, 0);
    create_cq(0, 4, 5, 0, 1, 99);
    // Create SQ
    create_sq(0, 0, 1);
    create_sq(0, POOL_COUNT + 1, 1);
    create_sq(0, 1, 1, 0);
    create_sq(0, 1, 1, 32'(MQES) + 1);
    create_sq(0, 1, 1, 63, 0);
    create_sq(0, 1, 0);
    create_sq(0, 1, 4);
    create_sq(0, 1, POOL_COUNT + 1);
    create_sq(0, 1, 1, 63, 1, 1, 64'h2_0004);
    add_step(STEP_SET_CC, 0, '0, 32'h0047_0001);
    create_sq(0, 1, 1);
    add_step(STEP_SET_CC, 0, '0, 32'h0046_0001);
    create_sq(0, 1, 1);
    create_sq(0, 1, 1);
    // A CQ of another function is not a CQ of this one
    create_cq(1, 1);
    create_sq(0, 2, 1);
    // Delete
    delete_sq(0, 0);
    delete_sq(0, 2);
    delete_sq(0, POOL_COUNT + 1);
    delete_cq(0, 0);
    delete_cq(0, 4);
    delete_cq(0, 1);
    delete_sq(0, 1);
    delete_cq(0, 1);
    delete_cq(0, 3);
    delete_cq(1, 1);
    // Unknown opcode
    add_step(STEP_CMD, 2, make_sqe(8'h06, 16'h20, 64'h0, 32'd1, 32'd0));
  endfunction

  function automatic void test_binding();
    create_cq(2, 1);
    create_cq(2, 4);
    create_sq(2, 1, 1, 15, 1, 0);
    create_sq(2, 2, 1, 15, 1, 1);
    create_sq(2, 3, 1, 15, 1, 3);
    create_sq(2, 4, 4);
    delete_cq(2, 1);
    delete_cq(2, 4);
    delete_sq(2, 2);
    delete_cq(2, 1);
    delete_sq(2, 1);
    delete_cq(2, 1);
    delete_sq(2, 3);
    delete_cq(2, 1);
    delete_sq(2, 4);
    delete_cq(2, 4);
    delete_cq(2, 4);
  endfunction

  function automatic void test_recreate();
    create_cq(3, 2, 7);
    create_sq(3, 2, 2, 7);
    delete_sq(3, 2);
    // Re-created queues announce a fresh create to every owner
    create_sq(3, 2, 2, 31, 1, 1, 64'h7_0000);
    delete_sq(3, 2);
    delete_cq(3, 2);
    create_cq(3, 2, 15, 1, 0, 0, 64'h7_1000);
    create_sq(3, 2, 2, 15);
    delete_sq(3, 2);
    delete_cq(3, 2);
  endfunction

  function automatic void test_life_clear();
    add_step(STEP_LIFE_SETUP, 1, '0, {4'd0, 12'd3, 4'd0, 12'd7});
    create_cq(1, 1);
    create_cq(1, 3);
    create_sq(1, 1, 3);
    create_sq(1, 2, 3);
    create_sq(1, 4, 1);
    add_step(STEP_LIFE_SETUP, 0, '0, {4'd0, 12'd31, 4'd0, 12'd31});
    create_cq(0, 2);
    create_sq(0, 2, 2);
    add_step(STEP_LIFE_CLEAR, 1);
    // Function 1 starts clean, function 0 is untouched
    create_cq(1, 1);
    create_sq(1, 1, 1);
    delete_sq(0, 2);
    delete_cq(0, 2);
    add_step(STEP_LIFE_CLEAR, 1);
    add_step(STEP_LIFE_CLEAR, 0);
    // Clearing a function with nothing created sends nothing
    add_step(STEP_LIFE_CLEAR, 2);
  endfunction

  function automatic void test_stale_gen();
    create_cq(2, 1);
    add_step(STEP_STALE_CMD, 2, make_sqe(
             OPC_CREATE_SQ, 16'h1, 64'h3000, {16'd15, 16'd1}, {16'd1, 16'd1}));
    add_step(STEP_STALE_CMD, 2, make_sqe(OPC_DELETE_CQ, 16'h1, 64'h0, {16'd0, 16'd1}, 32'd0));
    add_step(STEP_BUMP_GEN, 2);
    add_step(STEP_STALE_CMD, 2, make_sqe(OPC_DELETE_CQ, 16'h1, 64'h0, {16'd0, 16'd1}, 32'd0));
    delete_cq(2, 1);
  endfunction

  function automatic void test_reset_mid();
    create_cq(0, 1);
    create_sq(0, 1, 1);
    create_cq(1, 2);
    max_done_delay = 40;
    add_step(STEP_RESET_MID, 1, make_sqe(
             OPC_CREATE_SQ, 16'h30, 64'h5000, {16'd7, 16'd2}, {16'd2, 16'd1}));
    // Everything created before the reset is gone
    create_cq(0, 1);
    create_sq(0, 1, 1);
    delete_cq(1, 2);
    create_cq(1, 2);
    create_sq(1, 2, 2);
  endfunction

  function automatic void test_random(input int unsigned count);
    for (int i = 0; i < count; i++) begin
      int unsigned f;
      int unsigned kind;
      f = $urandom % NUM_FUNC;
      kind = $urandom % 12;
      case (kind)
        0, 1, 2:
        create_cq(f, $urandom % (POOL_COUNT + 2), 1 + $urandom % 64, ($urandom % 8) != 0,
                  1'($urandom % 2), $urandom % 34);
        3, 4, 5:
        create_sq(f, $urandom % (POOL_COUNT + 2), $urandom % (POOL_COUNT + 2), 1 + $urandom % 64,
                  ($urandom % 8) != 0, $urandom % 4);
        6, 7: delete_sq(f, $urandom % (POOL_COUNT + 2));
        8, 9: delete_cq(f, $urandom % (POOL_COUNT + 2));
        10: add_step(STEP_LIFE_TOGGLE, f);
        default: add_step(STEP_IDLE, f, '0, $urandom % 5);
      endcase
    end
  endfunction

  // Reset while a command waits for its acknowledgements, then start from a clean store
  task automatic reset_mid(input int unsigned f, input logic [SQE_W-1:0] sqe);
    seen_init.delete();
    track_qctx_cmd.tag   = next_tag;
    track_qctx_cmd.func  = FUNC_W'(f);
    track_qctx_cmd.gen   = life_fn_gen[f];
    track_qctx_cmd.sqe   = sqe;
    track_qctx_cmd_valid = 1'b1;
    forever begin
      #1;
      if (track_qctx_cmd_ready) break;
      @(negedge clk);
    end
    @(negedge clk);
    track_qctx_cmd_valid = 1'b0;
    while (seen_init.size() == 0) @(negedge clk);
    rst_n = 1'b0;
    track_qctx_cmd_valid = 1'b1;
    life_qctx_req_valid = 1'b1;
    repeat (3) begin
      @(negedge clk);
      check(!track_qctx_cmd_ready && !life_qctx_req_ready, "ready while in reset");
      check(!qctx_track_rsp_valid && !qctx_init_valid && !qctx_life_done_valid,
            "valid while in reset");
    end
    track_qctx_cmd_valid = 1'b0;
    life_qctx_req_valid = 1'b0;
    rst_n = 1'b1;
    for (int g = 0; g < NUM_FUNC; g++) begin
      admin_exists[g] = 1'b0;
      for (int q = 0; q <= POOL_COUNT; q++) begin
        sq_exists[g][q] = 1'b0;
        cq_exists[g][q] = 1'b0;
        cq_refs[g][q]   = 0;
      end
    end
  endtask

  // Step runner
  task automatic run_steps();
    while (steps.size() != 0) begin
      step_t step;
      step = steps.pop_front();
      case (step.kind)
        STEP_CMD: run_cmd(step.func, step.sqe, 1'b0);
        STEP_STALE_CMD: run_cmd(step.func, step.sqe, 1'b1);
        STEP_LIFE_SETUP:
        life_request(step.func, 1'b0, 32'(step.value[11:0]), 32'(step.value[27:16]));
        STEP_LIFE_CLEAR: life_request(step.func, 1'b1);
        STEP_LIFE_TOGGLE: life_request(step.func, admin_exists[step.func]);
        STEP_SET_CC: regs_fn_cc[step.func] = step.value;
        STEP_BUMP_GEN: life_fn_gen[step.func] = life_fn_gen[step.func] + 1;
        STEP_RESET_MID: reset_mid(step.func, step.sqe);
        default: wait_cycles(step.value);
      endcase
    end
  endtask

  // Reset and drive defaults
  task automatic reset_dut();
    rst_n = 1'b0;
    life_qctx_req_valid = 1'b0;
    life_qctx_req = '0;
    track_qctx_cmd_valid = 1'b0;
    track_qctx_cmd = '0;
    qctx_track_rsp_ready = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    // Command offered in the first cycle out of reset must be taken
    @(negedge clk);
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    next_tag = '0;
    max_done_delay = 6;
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
    for (int f = 0; f < NUM_FUNC; f++) begin
      regs_fn_cc[f] = 32'h0046_0001;
      life_fn_gen[f] = GEN_W'(f * 3);
      fw_fn_cfg[f] = '0;
      fw_fn_cfg[f].pool_base = 10'(f * POOL_COUNT);
      fw_fn_cfg[f].pool_count = 11'(POOL_COUNT);
      admin_exists[f] = 1'b0;
      for (int q = 0; q <= POOL_COUNT; q++) begin
        sq_exists[f][q] = 1'b0;
        cq_exists[f][q] = 1'b0;
        cq_refs[f][q] = 0;
        sq_cq[f][q] = 0;
      end
    end
    fw_glb_cfg = '0;
    fw_glb_cfg.cap_mqes = MQES;
    reset_dut();

    case (test_name)
      "status_codes": test_status_codes();
      "binding": test_binding();
      "recreate": test_recreate();
      "life_clear": test_life_clear();
      "stale_gen": test_stale_gen();
      "reset_mid": test_reset_mid();
      "random_delays": begin
        max_done_delay = 60;
        test_random(400);
      end
      "all": begin
        test_status_codes();
        test_binding();
        test_recreate();
        test_life_clear();
        test_stale_gen();
        test_reset_mid();
        test_random(300);
      end
      default: fail("unknown test");
    endcase
    run_steps();
    wait_cycles(20);
    foreach (status_count[status])
    $display("status %04h: %0d commands", status, status_count[status]);
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
