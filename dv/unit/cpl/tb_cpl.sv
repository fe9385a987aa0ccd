// Unit testbench for the completion and interrupt engine
module tb_cpl;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_POOL = 16;
  localparam int unsigned NUM_TAG = 256;
  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  localparam logic [PAGE_W-1:0] XLAT_XOR = 52'h00000_0000_7000;

  logic clk;
  logic rst_n;

  logic track_cpl_cqe_valid;
  logic track_cpl_cqe_ready;
  cqe_req_t track_cpl_cqe;
  logic cpl_track_free_valid;
  logic [TAG_W-1:0] cpl_track_free_tag;
  logic [NUM_FUNC-1:0][CPL_ROOM_W-1:0] cpl_track_room;
  logic qctx_init_valid;
  q_init_t qctx_init;
  logic cpl_qctx_init_done;
  logic cpl_fetch_sqhd_valid;
  logic [QID_W-1:0] cpl_fetch_sqhd_qid;
  logic [QPTR_W-1:0] fetch_cpl_sqhd;
  logic cpl_atc_req_valid;
  logic cpl_atc_req_ready;
  atc_req_t cpl_atc_req;
  logic atc_cpl_rsp_valid;
  atc_rsp_t atc_cpl_rsp;
  logic cpl_atc_rel_valid;
  epoch_rel_t cpl_atc_rel;
  logic cpl_tx_valid;
  logic cpl_tx_ready;
  tx_hdr_t cpl_tx_hdr;
  logic [TLP_W-1:0] cpl_tx_data;
  logic cpl_tx_last;
  logic cpl_tx_null;
  logic regs_cpl_msix_valid;
  mmio_req_t regs_cpl_msix;
  logic cpl_regs_msix_rdata_valid;
  logic [63:0] cpl_regs_msix_rdata;
  logic life_cpl_clear_valid;
  logic [FUNC_W-1:0] life_cpl_clear_func;
  logic life_cpl_clear_msix;
  logic cpl_life_fatal_valid;
  logic [FUNC_W-1:0] cpl_life_fatal_func;
  logic [NUM_FUNC-1:0] cpl_fn_busy;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0] fn_bme;
  logic [NUM_FUNC-1:0] fn_ats_en;
  logic [NUM_FUNC-1:0] fn_msix_en;
  logic [NUM_FUNC-1:0] fn_msix_mask;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;

  bnv_cpl #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL),
      .NUM_TAG (NUM_TAG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .track_cpl_cqe_valid(track_cpl_cqe_valid),
      .track_cpl_cqe_ready(track_cpl_cqe_ready),
      .track_cpl_cqe(track_cpl_cqe),
      .cpl_track_free_valid(cpl_track_free_valid),
      .cpl_track_free_tag(cpl_track_free_tag),
      .cpl_track_room(cpl_track_room),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .cpl_qctx_init_done(cpl_qctx_init_done),
      .cpl_fetch_sqhd_valid(cpl_fetch_sqhd_valid),
      .cpl_fetch_sqhd_qid(cpl_fetch_sqhd_qid),
      .fetch_cpl_sqhd(fetch_cpl_sqhd),
      .cpl_atc_req_valid(cpl_atc_req_valid),
      .cpl_atc_req_ready(cpl_atc_req_ready),
      .cpl_atc_req(cpl_atc_req),
      .atc_cpl_rsp_valid(atc_cpl_rsp_valid),
      .atc_cpl_rsp(atc_cpl_rsp),
      .cpl_atc_rel_valid(cpl_atc_rel_valid),
      .cpl_atc_rel(cpl_atc_rel),
      .cpl_tx_valid(cpl_tx_valid),
      .cpl_tx_ready(cpl_tx_ready),
      .cpl_tx_hdr(cpl_tx_hdr),
      .cpl_tx_data(cpl_tx_data),
      .cpl_tx_last(cpl_tx_last),
      .cpl_tx_null(cpl_tx_null),
      .regs_cpl_msix_valid(regs_cpl_msix_valid),
      .regs_cpl_msix(regs_cpl_msix),
      .cpl_regs_msix_rdata_valid(cpl_regs_msix_rdata_valid),
      .cpl_regs_msix_rdata(cpl_regs_msix_rdata),
      .life_cpl_clear_valid(life_cpl_clear_valid),
      .life_cpl_clear_func(life_cpl_clear_func),
      .life_cpl_clear_msix(life_cpl_clear_msix),
      .cpl_life_fatal_valid(cpl_life_fatal_valid),
      .cpl_life_fatal_func(cpl_life_fatal_func),
      .cpl_fn_busy(cpl_fn_busy),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fn_bme(fn_bme),
      .fn_ats_en(fn_ats_en),
      .fn_msix_en(fn_msix_en),
      .fn_msix_mask(fn_msix_mask),
      .fw_fn_cfg(fw_fn_cfg)
  );

  // Test control
  string test_name;
  int unsigned seed;
  string seed_text;
  longint unsigned cycle;
  longint unsigned watchdog_limit;
  int tx_ready_pct;
  int atc_ready_pct;
  int atc_max_delay;
  bit atc_reorder;
  bit [NUM_FUNC-1:0] ats_on;
  bit [NUM_FUNC-1:0] ats_fail;
  int atc_fn_delay[NUM_FUNC];

  assign fn_ats_en = ats_on;

  // Named seeds hash to a number, a number is taken as is
  function automatic int unsigned seed_from_text(input string text);
    int unsigned hash;
    if ((text.len() != 0) && (text[0] >= "0") && (text[0] <= "9")) return text.atoi();
    hash = 5381;
    for (int i = 0; i < text.len(); i++) hash = hash * 33 + int'(text[i]);
    return hash;
  endfunction

  task automatic fail(input string why);
    $display("TEST FAILED: %s: %s", test_name, why);
    $fatal(1);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      fail("watchdog expired");
    end
  end

  // CQ model, written from the queue rules
  typedef struct {
    bit exists;
    int func;
    longint unsigned base;
    int size;
    int vector;
    bit ien;
    int tail;
    bit phase;
  } cq_model_t;
  cq_model_t cq_model[NUM_QUEUE];

  typedef struct {
    int func;
    int cqid;
    longint unsigned addr;
    logic [127:0] data;
    int tag;
    bit write;
    longint unsigned offered;
  } exp_cqe_t;
  bit iso_on;
  int iso_func;
  int iso_n;
  int iso_max;
  exp_cqe_t exp_cqe[int unsigned];
  int unsigned seq_next;
  int unsigned cqes_written;
  int unsigned cqes_expected;

  bit [NUM_TAG-1:0] tag_busy;
  int tag_next;
  int tags_freed;

  logic [QPTR_W-1:0] sqhd_model[NUM_QUEUE];

  // MSI-X model
  bit [NUM_FUNC-1:0][31:0] pba_model;
  bit [NUM_FUNC-1:0][31:0] vmask_model;
  longint unsigned vaddr_model[NUM_FUNC][32];
  int unsigned vdata_model[NUM_FUNC][32];
  int msg_expected[NUM_FUNC][32];
  int msg_seen[NUM_FUNC][32];
  bit coal_mode;
  longint unsigned msg_last_cycle;

  // Epoch accounting of translations handed to the unit
  int epoch_out[NUM_FUNC][4];
  longint unsigned bme_low_since[NUM_FUNC];
  longint unsigned tx_offer_start;
  logic tx_offer_q;
  int fatal_seen[NUM_FUNC];

  // SQHD responder, one cycle after the request
  always_ff @(posedge clk) begin
    if (cpl_fetch_sqhd_valid) begin
      fetch_cpl_sqhd <= sqhd_model[cpl_fetch_sqhd_qid];
    end else begin
      fetch_cpl_sqhd <= 16'hdead;
    end
  end

  // Translation model
  typedef struct {
    atc_req_t req;
    longint unsigned due;
  } atc_pend_t;
  atc_pend_t atc_pend[$];

  always @(negedge clk) begin
    cpl_atc_req_ready <= rst_n && (($urandom % 100) < atc_ready_pct);
    cpl_tx_ready <= ($urandom % 100) < tx_ready_pct;
  end

  always @(posedge clk) begin
    atc_cpl_rsp_valid <= 1'b0;
    if (rst_n && cpl_atc_req_valid && cpl_atc_req_ready) begin
      atc_pend.push_back(
          '{req: cpl_atc_req,
          due: cycle + 1 + atc_fn_delay[cpl_atc_req.func] + ($urandom % (atc_max_delay + 1))});
    end
    if (!rst_n) begin
      atc_pend.delete();
    end else if (atc_pend.size() > 0) begin
      int pick;
      pick = atc_reorder ? int'($urandom % atc_pend.size()) : 0;
      // In order, a function whose translation is slow does not hold up another's
      if (!atc_reorder) begin
        for (int k = atc_pend.size() - 1; k >= 0; k--) if (atc_pend[k].due <= cycle) pick = k;
      end
      if (atc_pend[pick].due <= cycle) begin
        atc_req_t r;
        int ep;
        r = atc_pend[pick].req;
        atc_pend.delete(pick);
        ep = $urandom % 4;
        atc_cpl_rsp_valid <= 1'b1;
        atc_cpl_rsp.id <= r.id;
        atc_cpl_rsp.epoch <= EPOCH_W'(ep);
        if (ats_on[r.func]) begin
          atc_cpl_rsp.page <= r.page ^ XLAT_XOR;
          atc_cpl_rsp.at   <= 1'b1;
          atc_cpl_rsp.ok   <= !ats_fail[r.func];
          if (!ats_fail[r.func]) epoch_out[r.func][ep]++;
        end else begin
          atc_cpl_rsp.page <= r.page;
          atc_cpl_rsp.at   <= 1'b0;
          atc_cpl_rsp.ok   <= 1'b1;
          epoch_out[r.func][ep]++;
        end
      end
    end
    if (rst_n && cpl_atc_rel_valid) begin
      epoch_out[cpl_atc_rel.func][cpl_atc_rel.epoch]--;
      if (epoch_out[cpl_atc_rel.func][cpl_atc_rel.epoch] < 0) fail("epoch release without count");
    end
    if (rst_n && cpl_life_fatal_valid) begin
      fatal_seen[cpl_life_fatal_func]++;
    end
  end

  // Transmit monitor
  tx_hdr_t tx_hold_hdr;
  logic tx_hold_valid;

  // The tag of a CQE is freed in the cycle after it leaves
  logic free_due_valid;
  logic [TAG_W-1:0] free_due_tag;

  always @(posedge clk) begin
    if (cpl_tx_valid && !tx_offer_q) tx_offer_start = cycle;
    free_due_valid <= 1'b0;
    if (rst_n && free_due_valid && (!cpl_track_free_valid || cpl_track_free_tag != free_due_tag))
      fail("tag not freed in the cycle after its CQE");
    tx_offer_q <= rst_n && cpl_tx_valid && !cpl_tx_ready;
    if (!rst_n) begin
      tx_hold_valid <= 1'b0;
    end else begin
      if (tx_hold_valid && (cpl_tx_hdr != tx_hold_hdr || !cpl_tx_valid)) begin
        fail("transmit request changed before it was taken");
      end
      tx_hold_valid <= cpl_tx_valid && !cpl_tx_ready;
      tx_hold_hdr   <= cpl_tx_hdr;
    end
    if (rst_n && cpl_tx_valid && cpl_tx_ready) begin
      if (!cpl_tx_last || (cpl_tx_hdr.kind != TX_MWR && !cpl_tx_null))
        fail("transmit request is not a one-beat MWr");
      if (cpl_tx_null) begin
        if (!cpl_tx_hdr.epoch_release) fail("empty TLP without a release");
        epoch_out[cpl_tx_hdr.func][cpl_tx_hdr.epoch]--;
        if (epoch_out[cpl_tx_hdr.func][cpl_tx_hdr.epoch] < 0)
          fail("empty TLP released an epoch with no count");
      end else if (cpl_tx_hdr.len_dw == 10'd4) begin
        int unsigned seq;
        exp_cqe_t e;
        longint unsigned xaddr;
        seq = cpl_tx_data[31:0];
        if (!exp_cqe.exists(seq)) fail($sformatf("CQE with unknown DW0 %0d", seq));
        e = exp_cqe[seq];
        if (!e.write) fail($sformatf("CQE %0d should not be written", seq));
        xaddr = ats_on[e.func] ? {e.addr[63:12] ^ XLAT_XOR, e.addr[11:0]} : e.addr;
        if (cpl_tx_hdr.addr != xaddr)
          fail($sformatf("CQE %0d address %h, expected %h", seq, cpl_tx_hdr.addr, xaddr));
        if (cpl_tx_hdr.at != ats_on[e.func]) fail("CQE translated flag");
        if (cpl_tx_hdr.func != FUNC_W'(e.func)) fail("CQE function");
        if (cpl_tx_data[127:0] != e.data)
          fail($sformatf("CQE %0d data %h, expected %h", seq, cpl_tx_data[127:0], e.data));
        if (cpl_tx_hdr.first_be != 4'hf || cpl_tx_hdr.last_be != 4'hf) fail("CQE byte enables");
        if (!ats_on[e.func] && cpl_tx_hdr.epoch_release) fail("untranslated CQE with a release");
        if (cpl_tx_hdr.epoch_release) begin
          epoch_out[e.func][cpl_tx_hdr.epoch]--;
          if (epoch_out[e.func][cpl_tx_hdr.epoch] < 0) fail("CQE released an epoch with no count");
        end
        if (bme_low_since[e.func] != 0 && tx_offer_start > bme_low_since[e.func] + 2)
          fail($sformatf("CQE of function %0d offered %0d cycles after bus mastering fell", e.func,
                         tx_offer_start - bme_low_since[e.func]));
        free_due_valid <= 1'b1;
        free_due_tag   <= TAG_W'(e.tag);
        exp_cqe.delete(seq);
        cqes_written++;
        if (iso_on && (e.func == iso_func)) begin
          int lat;
          lat = int'(cycle - e.offered);
          iso_n++;
          if (lat > iso_max) iso_max = lat;
        end
        msix_on_cqe(e.func, e.cqid);
      end else if (cpl_tx_hdr.len_dw == 10'd1) begin
        bit found;
        found = 0;
        if (cpl_tx_hdr.epoch_release || cpl_tx_hdr.at) fail("message with translation fields");
        if (bme_low_since[cpl_tx_hdr.func] != 0 &&
            tx_offer_start > bme_low_since[cpl_tx_hdr.func] + 2)
          fail("message offered after bus mastering fell");
        for (int v = 0; v < 32; v++) begin
          int f;
          f = cpl_tx_hdr.func;
          if (!found && vaddr_model[f][v] == cpl_tx_hdr.addr && vdata_model[f][v] == cpl_tx_data[31:0]) begin
            found = 1;
            msg_seen[f][v]++;
            msg_last_cycle = cycle;
            if (msg_seen[f][v] > msg_expected[f][v])
              fail($sformatf("message for function %0d vector %0d before its CQE", f, v));
          end
        end
        if (!found)
          fail($sformatf("message to unknown address %h data %h", cpl_tx_hdr.addr, cpl_tx_data[31:0]
               ));
      end else begin
        fail("unexpected TLP length");
      end
    end
    if (rst_n && cpl_track_free_valid) begin
      if (!tag_busy[cpl_track_free_tag])
        fail($sformatf("free of idle tag %0d", cpl_track_free_tag));
      tag_busy[cpl_track_free_tag] = 1'b0;
      tags_freed++;
    end
  end

  function automatic void msix_on_cqe(int f, int cq);
    int v;
    if (!cq_model[cq].ien || !fn_msix_en[f] || coal_mode) return;
    v = cq_model[cq].vector;
    if (fn_msix_mask[f] || vmask_model[f][v]) pba_model[f][v] = 1'b1;
    else msg_expected[f][v]++;
  endfunction

  // Drivers
  task automatic clear_inputs();
    track_cpl_cqe_valid = 1'b0;
    track_cpl_cqe = '0;
    qctx_init_valid = 1'b0;
    qctx_init = '0;
    regs_cpl_msix_valid = 1'b0;
    regs_cpl_msix = '0;
    life_cpl_clear_valid = 1'b0;
    life_cpl_clear_func = '0;
    life_cpl_clear_msix = 1'b0;
    life_fn_gen = '0;
    for (int f = 0; f < NUM_FUNC; f++) life_fn_state[f] = FN_RUN;
    fn_bme = '1;
    fn_msix_en = '1;
    fn_msix_mask = '0;
    fw_fn_cfg = '0;
  endtask

  task automatic init_event(input bit is_cq, input bit del, input int qid, input int func,
                            input longint unsigned base, input int size, input int vector,
                            input bit ien);
    int wait_cycles;
    @(negedge clk);
    qctx_init_valid = 1'b1;
    qctx_init = '0;
    qctx_init.del = del;
    qctx_init.is_cq = is_cq;
    qctx_init.qid = QID_W'(qid);
    qctx_init.func = FUNC_W'(func);
    qctx_init.size = QPTR_W'(size);
    qctx_init.base = base;
    qctx_init.vector = VEC_W'(vector);
    qctx_init.ien = ien;
    @(negedge clk);
    qctx_init_valid = 1'b0;
    wait_cycles = 0;
    while (!cpl_qctx_init_done) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 20) fail("no init done");
    end
    @(negedge clk);
    if (cpl_qctx_init_done) fail("init done pulsed twice");
    if (is_cq) begin
      cq_model[qid] = '{
          exists: !del,
          func: func,
          base: base,
          size: size,
          vector: vector,
          ien: ien,
          tail: 0,
          phase: 1'b1
      };
    end
  endtask

  task automatic create_cq(input int qid, input int func, input longint unsigned base,
                           input int size, input int vector, input bit ien);
    init_event(1'b1, 1'b0, qid, func, base, size, vector, ien);
  endtask

  task automatic send_cqe(input int cqid, input int sqid, input int host_sqid, input int cid,
                          input int status, input int gen);
    int tag;
    int unsigned seq;
    int f;
    exp_cqe_t e;
    bit live;
    f = cq_model[cqid].func;
    while (tag_busy[tag_next]) begin
      tag_next = (tag_next + 1) % NUM_TAG;
      if (tag_next == 0) @(negedge clk);
    end
    tag = tag_next;
    tag_next = (tag_next + 1) % NUM_TAG;
    seq = seq_next++;
    track_cpl_cqe_valid = 1'b1;
    track_cpl_cqe.tag = TAG_W'(tag);
    track_cpl_cqe.func = FUNC_W'(f);
    track_cpl_cqe.gen = GEN_W'(gen);
    track_cpl_cqe.cqid = QID_W'(cqid);
    track_cpl_cqe.sqid = QID_W'(sqid);
    track_cpl_cqe.host_sqid = HQID_W'(host_sqid);
    track_cpl_cqe.cid = 16'(cid);
    track_cpl_cqe.status = STATUS_W'(status);
    track_cpl_cqe.dw0 = seq;
    track_cpl_cqe.dw1 = $urandom;
    e.offered = cycle;
    #1;
    while (!track_cpl_cqe_ready) begin
      @(negedge clk);
      #1;
    end
    tag_busy[tag] = 1'b1;
    live = (GEN_W'(gen) == life_fn_gen[f]);
    e.func = f;
    e.cqid = cqid;
    e.tag = tag;
    e.write = live && fn_bme[f] && (life_fn_state[f] != FN_FATAL) && !ats_fail[f];
    e.addr = cq_model[cqid].base + 64'(cq_model[cqid].tail) * 16;
    e.data = {
      STATUS_W'(status),
      cq_model[cqid].phase,
      16'(cid),
      16'(host_sqid),
      sqhd_model[sqid],
      track_cpl_cqe.dw1,
      seq
    };
    exp_cqe[seq] = e;
    if (e.write) cqes_expected++;
    if (live) begin
      if (cq_model[cqid].tail == cq_model[cqid].size) begin
        cq_model[cqid].tail  = 0;
        cq_model[cqid].phase = !cq_model[cqid].phase;
      end else begin
        cq_model[cqid].tail++;
      end
    end
    @(negedge clk);
    track_cpl_cqe_valid = 1'b0;
  endtask

  task automatic drain(input int limit);
    int n;
    n = 0;
    while (cqes_written != cqes_expected || msgs_pending() || cpl_tx_valid) begin
      @(negedge clk);
      n++;
      if (n > limit) fail($sformatf("drain: %0d of %0d CQEs written", cqes_written, cqes_expected));
    end
    repeat (20) @(negedge clk);
  endtask

  function automatic bit msgs_pending();
    for (int f = 0; f < NUM_FUNC; f++)
    for (int v = 0; v < 32; v++) if (msg_seen[f][v] != msg_expected[f][v]) return 1;
    return 0;
  endfunction

  // Host MMIO access to the MSI-X table and PBA
  logic [63:0] rdata_queue[$];
  always @(posedge clk) begin
    if (rst_n && cpl_regs_msix_rdata_valid) rdata_queue.push_back(cpl_regs_msix_rdata);
  end

  task automatic mmio_write(input int func, input int addr, input logic [7:0] be,
                            input logic [63:0] data);
    @(negedge clk);
    regs_cpl_msix_valid = 1'b1;
    regs_cpl_msix = '0;
    regs_cpl_msix.func = FUNC_W'(func);
    regs_cpl_msix.write = 1'b1;
    regs_cpl_msix.addr = BAR_ADDR_W'(addr);
    regs_cpl_msix.byte_en = be;
    regs_cpl_msix.data = data;
    @(negedge clk);
    regs_cpl_msix_valid = 1'b0;
  endtask

  task automatic mmio_read_issue(input int func, input int addr);
    regs_cpl_msix_valid = 1'b1;
    regs_cpl_msix = '0;
    regs_cpl_msix.func = FUNC_W'(func);
    regs_cpl_msix.addr = BAR_ADDR_W'(addr);
    regs_cpl_msix.byte_en = 8'hff;
  endtask

  task automatic mmio_read(input int func, input int addr, output logic [63:0] data);
    int n;
    @(negedge clk);
    mmio_read_issue(func, addr);
    @(negedge clk);
    regs_cpl_msix_valid = 1'b0;
    n = 0;
    while (rdata_queue.size() == 0) begin
      @(negedge clk);
      if (++n > 10) fail("no MMIO read data");
    end
    data = rdata_queue.pop_front();
  endtask

  task automatic program_vector(input int f, input int v, input longint unsigned addr,
                                input int unsigned data, input bit mask);
    mmio_write(f, 'h4000 + 16 * v, 8'hff, addr);
    mmio_write(f, 'h4008 + 16 * v, 8'hff, {31'b0, mask, data});
    vaddr_model[f][v] = addr;
    vdata_model[f][v] = data;
    vmask_model[f][v] = mask;
  endtask

  task automatic set_vector_mask(input int f, input int v, input bit mask);
    mmio_write(f, 'h400c + 16 * v, 8'hf0, {31'b0, mask, 32'b0});
    vmask_model[f][v] = mask;
    if (!mask && pba_model[f][v] && fn_msix_en[f] && !fn_msix_mask[f]) begin
      pba_model[f][v] = 1'b0;
      msg_expected[f][v]++;
    end
  endtask

  task automatic check_pba(input int f);
    logic [63:0] d;
    mmio_read(f, 'h5000, d);
    if (d != {32'b0, pba_model[f]})
      fail($sformatf("PBA of function %0d is %h, expected %h", f, d, pba_model[f]));
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    clear_inputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Tests
  task automatic test_phase(input int entries);
    int total;
    longint unsigned start;
    create_cq(NUM_FUNC + 3, 1, 64'h0000_0012_3456_0000, entries - 1, 0, 1'b0);
    sqhd_model[NUM_FUNC+2] = 16'h0042;
    total = 2 * entries + 3;
    start = cycle;
    for (int i = 0; i < total; i++) begin
      send_cqe(NUM_FUNC + 3, NUM_FUNC + 2, 3, i & 16'hffff, 0, 0);
    end
    drain(20 * total + 1000);
    // With the port and translations always ready, one CQE leaves per cycle
    if (tx_ready_pct == 100 && (cycle - start) > longint'(total) + 100)
      fail($sformatf("%0d CQEs took %0d cycles", total, cycle - start));
  endtask

  task automatic test_back_to_back();
    create_cq(NUM_FUNC + 0, 0, 64'h0000_0000_8000_0000, 63, 0, 1'b0);
    create_cq(NUM_FUNC + 1, 0, 64'h0000_0001_0000_0000, 5, 0, 1'b0);
    create_cq(1, 1, 64'h0000_0000_0004_0000, 3, 0, 1'b0);
    for (int i = 0; i < 400; i++) begin
      int pick;
      pick = ($urandom % 4 == 0) ? ($urandom % 2) + 1 : 0;
      case (pick)
        0: send_cqe(NUM_FUNC + 0, NUM_FUNC + 0, 1, i, 0, 0);
        1: send_cqe(NUM_FUNC + 1, NUM_FUNC + 1, 2, i, 0, 0);
        default: send_cqe(1, 1, 0, i, 0, 0);
      endcase
    end
    drain(20000);
  endtask

  task automatic test_n_to_1();
    create_cq(NUM_FUNC + 5, 2, 64'h0000_0000_0010_0000, 31, 0, 1'b0);
    for (int s = 0; s < 4; s++) sqhd_model[NUM_FUNC+5+s] = QPTR_W'(100 * s + 7);
    for (int i = 0; i < 200; i++) begin
      int s;
      s = $urandom % 4;
      send_cqe(NUM_FUNC + 5, NUM_FUNC + 5 + s, s + 1, i, (i % 7 == 0) ? 15'h0004 : 15'h0, 0);
      sqhd_model[NUM_FUNC+5+s] = sqhd_model[NUM_FUNC+5+s] + 1;
    end
    drain(20000);
  endtask

  task automatic test_msix();
    logic [63:0] d;
    // Reset values, read in the first cycle after reset
    mmio_read(2, 'h4008 + 16 * 5, d);
    if (d != 64'h0000_0001_0000_0000) fail($sformatf("reset vector control %h", d));
    mmio_read(2, 'h4000 + 16 * 5, d);
    if (d != 64'h0) fail("reset vector address");
    // Byte enables
    mmio_write(2, 'h4000 + 16 * 5, 8'h0f, 64'hffff_ffff_1234_5678);
    mmio_write(2, 'h4000 + 16 * 5, 8'h30, 64'h0000_abcd_0000_0000);
    mmio_read(2, 'h4000 + 16 * 5, d);
    if (d != 64'h0000_abcd_1234_5678) fail($sformatf("byte-enable merge %h", d));
    // Back-to-back reads return in order
    @(negedge clk);
    mmio_read_issue(2, 'h4000 + 16 * 5);
    @(negedge clk);
    mmio_read_issue(2, 'h4008 + 16 * 5);
    @(negedge clk);
    mmio_read_issue(2, 'h5000);
    @(negedge clk);
    regs_cpl_msix_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (rdata_queue.size() != 3) fail("read data count");
    if (rdata_queue[0] != 64'h0000_abcd_1234_5678 || rdata_queue[1] != 64'h0000_0001_0000_0000 ||
        rdata_queue[2] != 64'h0)
      fail("read data order");
    rdata_queue.delete();

    program_vector(2, 3, 64'h0000_0000_fee0_1000, 32'h0000_4003, 1'b0);
    program_vector(2, 4, 64'h0000_0010_fee0_2000, 32'h0000_4004, 1'b1);
    program_vector(3, 0, 64'h0000_0000_fee0_3000, 32'h0000_5000, 1'b0);
    create_cq(NUM_FUNC + 8, 2, 64'h0000_0000_0020_0000, 15, 3, 1'b1);
    create_cq(NUM_FUNC + 9, 2, 64'h0000_0000_0030_0000, 15, 4, 1'b1);
    create_cq(NUM_FUNC + 10, 3, 64'h0000_0000_0040_0000, 15, 0, 1'b1);

    // Unmasked vector: one message per CQE
    for (int i = 0; i < 5; i++) send_cqe(NUM_FUNC + 8, NUM_FUNC + 8, 1, i, 0, 0);
    drain(2000);
    if (msg_seen[2][3] != 5) fail("unmasked vector message count");
    // Masked vector: pending bit, then one message on unmask
    send_cqe(NUM_FUNC + 9, NUM_FUNC + 9, 2, 9, 0, 0);
    send_cqe(NUM_FUNC + 9, NUM_FUNC + 9, 2, 10, 0, 0);
    drain(2000);
    if (msg_seen[2][4] != 0) fail("masked vector sent a message");
    check_pba(2);
    set_vector_mask(2, 4, 1'b0);
    drain(2000);
    if (msg_seen[2][4] != 1) fail("unmask did not send the pending message");
    check_pba(2);
    // Function mask
    fn_msix_mask[3] = 1'b1;
    for (int i = 0; i < 3; i++) send_cqe(NUM_FUNC + 10, NUM_FUNC + 10, 1, i, 0, 0);
    drain(2000);
    check_pba(3);
    if (msg_seen[3][0] != 0) fail("function mask ignored");
    @(negedge clk);
    fn_msix_mask[3] = 1'b0;
    pba_model[3][0] = 1'b0;
    msg_expected[3][0]++;
    drain(2000);
    check_pba(3);
    // MSI-X disabled: nothing at all
    fn_msix_en[2] = 1'b0;
    send_cqe(NUM_FUNC + 8, NUM_FUNC + 8, 1, 20, 0, 0);
    send_cqe(NUM_FUNC + 9, NUM_FUNC + 9, 2, 21, 0, 0);
    drain(2000);
    check_pba(2);
    fn_msix_en[2] = 1'b1;
    // Function clear with MSI-X resets the table
    set_vector_mask(2, 4, 1'b1);
    send_cqe(NUM_FUNC + 9, NUM_FUNC + 9, 2, 22, 0, 0);
    drain(2000);
    check_pba(2);
    @(negedge clk);
    life_cpl_clear_valid = 1'b1;
    life_cpl_clear_func  = 2;
    life_cpl_clear_msix  = 1'b1;
    @(negedge clk);
    life_cpl_clear_valid = 1'b0;
    pba_model[2] = '0;
    check_pba(2);
    mmio_read(2, 'h4008 + 16 * 3, d);
    if (d != 64'h0000_0001_0000_0000) fail("clear did not reset the vector");
    check_pba(3);
  endtask

  task automatic test_stale();
    create_cq(NUM_FUNC + 4, 1, 64'h0000_0000_0050_0000, 7, 0, 1'b0);
    for (int i = 0; i < 4; i++) send_cqe(NUM_FUNC + 4, NUM_FUNC + 4, 1, i, 0, 0);
    drain(2000);
    @(negedge clk);
    life_fn_gen[1] = 8'd1;
    for (int i = 0; i < 6; i++) send_cqe(NUM_FUNC + 4, NUM_FUNC + 4, 1, 10 + i, 0, 0);
    for (int i = 0; i < 6; i++) send_cqe(NUM_FUNC + 4, NUM_FUNC + 4, 1, 20 + i, 0, 1);
    drain(2000);
    if (tag_busy != '0) fail("stale completion kept its tag");
  endtask

  task automatic test_fatal_hold();
    int n;
    create_cq(NUM_FUNC + 6, 2, 64'h0000_0000_0060_0000, 7, 0, 1'b0);
    create_cq(NUM_FUNC + 7, 3, 64'h0000_0000_0070_0000, 7, 0, 1'b0);
    @(negedge clk);
    fn_bme[2] = 1'b0;
    life_fn_state[2] = FN_FATAL;
    for (int i = 0; i < 40; i++) begin
      send_cqe(NUM_FUNC + 6, NUM_FUNC + 6, 1, i, 0, 0);
      send_cqe(NUM_FUNC + 7, NUM_FUNC + 7, 1, i, 0, 0);
    end
    drain(4000);
    if (!cpl_fn_busy[2]) fail("held function not busy");
    if (cpl_fn_busy[3]) fail("other function busy");
    if ($countones(tag_busy) != 40)
      fail($sformatf("%0d tags busy, expected the 40 held", $countones(tag_busy)));
    // Function reset begins: the held completions go back to the tracker
    @(negedge clk);
    life_fn_gen[2] = 8'd1;
    life_fn_state[2] = FN_RESET;
    n = 0;
    while (tag_busy != '0) begin
      @(negedge clk);
      if (++n > 1000) fail("held tags not freed after reset");
    end
    repeat (4) @(negedge clk);
    if (cpl_fn_busy[2]) fail("function still busy after discard");
  endtask

  task automatic test_xlat_fail();
    int n;
    create_cq(NUM_FUNC + 11, 1, 64'h0000_0000_0080_0000, 7, 0, 1'b0);
    ats_on[1]   = 1'b1;
    ats_fail[1] = 1'b1;
    send_cqe(NUM_FUNC + 11, NUM_FUNC + 11, 1, 1, 0, 0);
    n = 0;
    while (fatal_seen[1] == 0) begin
      @(negedge clk);
      if (++n > 200) fail("no fatal report for a failed CQE translation");
    end
    life_fn_state[1] = FN_FATAL;
    fn_bme[1] = 1'b0;
    repeat (20) @(negedge clk);
    if (!cpl_fn_busy[1] || tag_busy == '0) fail("failed CQE not held");
    life_fn_gen[1] = 8'd1;
    life_fn_state[1] = FN_RESET;
    ats_fail[1] = 1'b0;
    n = 0;
    while (tag_busy != '0) begin
      @(negedge clk);
      if (++n > 200) fail("failed CQE tag not freed after reset");
    end
  endtask

  task automatic test_random_setup();
    for (int q = 0; q < 8; q++) begin
      int f;
      f = q % NUM_FUNC;
      create_cq(NUM_FUNC + q, f,
                64'h0000_0000_1000_0000 + 64'(q) * 64'h10_0000 + 64'h1000 * (q % 3),
                1 + ($urandom % 300), q % 4, q[0]);
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int v = 0; v < 4; v++)
      program_vector(f, v, 64'h0000_0000_fee0_0000 + 64'(f * 256 + v * 4), 32'(f * 100 + v), 1'b0);
    end
    ats_on = 4'b1010;
  endtask

  task automatic test_random();
    test_random_setup();
    for (int i = 0; i < 3000; i++) begin
      int q;
      q = $urandom % 8;
      send_cqe(NUM_FUNC + q, NUM_FUNC + ($urandom % 8), q, i, 0, 0);
      if ($urandom % 5 == 0) sqhd_model[NUM_FUNC+($urandom%8)] = 16'($urandom);
      if ($urandom % 8 == 0) @(negedge clk);
    end
    drain(50000);
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after it
  task automatic test_reset_mid();
    logic [63:0] d;
    test_random_setup();
    for (int i = 0; i < 300; i++) begin
      send_cqe(NUM_FUNC + ($urandom % 8), NUM_FUNC, 1, i, 0, 0);
    end
    mmio_write(1, 'h4000, 8'hff, 64'h1234);
    @(negedge clk);
    rst_n = 1'b0;
    clear_inputs();
    exp_cqe.delete();
    tag_busy = '0;
    cqes_written = 0;
    cqes_expected = 0;
    rdata_queue.delete();
    for (int f = 0; f < NUM_FUNC; f++) begin
      pba_model[f]   = '0;
      vmask_model[f] = '1;
      for (int e = 0; e < 4; e++) epoch_out[f][e] = 0;
      for (int v = 0; v < 32; v++) begin
        msg_expected[f][v] = 0;
        msg_seen[f][v] = 0;
        vaddr_model[f][v] = 0;
        vdata_model[f][v] = 0;
      end
    end
    repeat (3) @(negedge clk);
    if (cpl_tx_valid || cpl_atc_req_valid || cpl_track_free_valid || track_cpl_cqe_ready)
      fail("outputs active in reset");
    rst_n = 1'b1;
    mmio_read_issue(1, 'h4008);
    #1;
    if (track_cpl_cqe_ready) fail("completion port ready before the first clock edge out of reset");
    @(negedge clk);
    regs_cpl_msix_valid = 1'b0;
    // The run flag is set on the first clock edge out of reset
    if (!track_cpl_cqe_ready) fail("completion port not ready in the first cycle after reset");
    repeat (3) @(negedge clk);
    if (rdata_queue.size() != 1 || rdata_queue[0] != 64'h0000_0001_0000_0000)
      fail("MSI-X entry not at its reset value after reset");
    rdata_queue.delete();
    mmio_read(1, 'h4000, d);
    if (d != 64'h0) fail("MSI-X address survived reset");
    test_random_setup();
    for (int i = 0; i < 500; i++) begin
      send_cqe(NUM_FUNC + ($urandom % 8), NUM_FUNC + ($urandom % 8), 2, i, 0, 0);
    end
    drain(20000);
  endtask

  // Count and time coalescing: four CQEs per message, leftovers after three ticks of 400 cycles
  // Function 1's CQ page takes 400 cycles to translate while function 2's translations are
  // immediate. The tracker stream carries 40 CQEs of function 1 interleaved with function 2's,
  // then function 2's alone. Every CQE of function 2 must be written within 16 cycles of being
  // offered, which needs function 1's waiting CQEs kept out of function 2's way.
  task automatic test_xlat_isolate();
    tx_ready_pct = 100;
    atc_ready_pct = 100;
    atc_max_delay = 0;
    atc_reorder = 1'b0;
    ats_on = 4'b0110;
    atc_fn_delay[1] = 400;
    create_cq(NUM_FUNC + 0, 1, 64'h0000_0000_0020_0000, 255, 0, 1'b0);
    create_cq(NUM_FUNC + 1, 2, 64'h0000_0000_0030_0000, 1023, 0, 1'b0);
    iso_func = 2;
    iso_n = 0;
    iso_max = 0;
    iso_on = 1;
    for (int i = 0; i < 80; i++) begin
      if (i % 2 == 0) send_cqe(NUM_FUNC + 0, NUM_FUNC + 0, 1, i, 0, 0);
      else send_cqe(NUM_FUNC + 1, NUM_FUNC + 1, 1, i, 0, 0);
    end
    for (int i = 0; i < 160; i++) send_cqe(NUM_FUNC + 1, NUM_FUNC + 1, 1, i, 0, 0);
    drain(5000);
    iso_on = 0;
    $display("xlat_isolate: %0d CQEs of function 2, written up to %0d cycles after offer", iso_n,
             iso_max);
    if (iso_n != 200) fail($sformatf("%0d CQEs of function 2 seen", iso_n));
    if (iso_max > 16)
      fail($sformatf(
           "a CQE of function 2 waited %0d cycles behind function 1's missing translation", iso_max
           ));
  endtask

  task automatic test_coalesce();
    longint unsigned last_cqe;
    int n;
    coal_mode = 1'b1;
    fw_fn_cfg[2].coal_count = 8'd4;
    fw_fn_cfg[2].coal_time = 16'd3;
    program_vector(2, 0, 64'h0000_0000_fee0_0100, 32'h0000_0777, 1'b0);
    create_cq(NUM_FUNC + 2, 2, 64'h0000_0000_0090_0000, 31, 0, 1'b1);
    msg_expected[2][0] = 3;
    for (int i = 0; i < 10; i++) send_cqe(NUM_FUNC + 2, NUM_FUNC + 2, 1, i, 0, 0);
    last_cqe = cycle;
    n = 0;
    while (msg_seen[2][0] < 2) begin
      @(negedge clk);
      if (++n > 200) fail("count threshold did not release the interrupts");
    end
    repeat (200) @(negedge clk);
    if (msg_seen[2][0] != 2) fail($sformatf("%0d messages after 10 CQEs", msg_seen[2][0]));
    n = 0;
    while (msg_seen[2][0] < 3) begin
      @(negedge clk);
      if (++n > 4000) fail("time threshold did not release the interrupt");
    end
    // Expiry on the third tick after the first counted CQE, then at most one scan lap
    if (msg_last_cycle - last_cqe < 2 * 400 || msg_last_cycle - last_cqe > 3 * 400 + 2112)
      fail($sformatf("timed release after %0d cycles", msg_last_cycle - last_cqe));
    // A masked vector collects the released interrupt in its pending bit
    set_vector_mask(2, 0, 1'b1);
    for (int i = 0; i < 4; i++) send_cqe(NUM_FUNC + 2, NUM_FUNC + 2, 1, 20 + i, 0, 0);
    drain(2000);
    pba_model[2][0] = 1'b1;
    check_pba(2);
    set_vector_mask(2, 0, 1'b0);
    drain(2000);
    check_pba(2);
  endtask

  // Functions 0, 1 and 3 wait 400 cycles for every CQ page translation while function 2's are
  // immediate. Eight CQEs each of functions 0 and 1 are inside the engine before function 2
  // starts, and every CQE of function 2 must still be written within 16 cycles of being offered.
  task automatic test_xlat_isolate_many();
    tx_ready_pct = 100;
    atc_ready_pct = 100;
    atc_max_delay = 0;
    atc_reorder = 1'b0;
    ats_on = 4'b1111;
    atc_fn_delay[0] = 400;
    atc_fn_delay[1] = 400;
    atc_fn_delay[3] = 400;
    create_cq(NUM_FUNC + 0, 0, 64'h0000_0000_0020_0000, 255, 0, 1'b0);
    create_cq(NUM_FUNC + 1, 1, 64'h0000_0000_0030_0000, 255, 0, 1'b0);
    create_cq(NUM_FUNC + 2, 2, 64'h0000_0000_0040_0000, 1023, 0, 1'b0);
    create_cq(NUM_FUNC + 3, 3, 64'h0000_0000_0050_0000, 255, 0, 1'b0);
    for (int i = 0; i < 8; i++) begin
      send_cqe(NUM_FUNC + 0, NUM_FUNC + 0, 1, i, 0, 0);
      send_cqe(NUM_FUNC + 1, NUM_FUNC + 1, 1, i, 0, 0);
    end
    iso_func = 2;
    iso_n = 0;
    iso_max = 0;
    iso_on = 1;
    for (int i = 0; i < 120; i++) begin
      send_cqe(NUM_FUNC + 2, NUM_FUNC + 2, 1, i, 0, 0);
      if (i % 16 == 0) send_cqe(NUM_FUNC + 3, NUM_FUNC + 3, 1, i, 0, 0);
    end
    drain(5000);
    iso_on = 0;
    $display("xlat_isolate_many: %0d CQEs of function 2, written up to %0d cycles after offer",
             iso_n, iso_max);
    if (iso_n != 120) fail($sformatf("%0d CQEs of function 2 seen", iso_n));
    if (iso_max > 16)
      fail($sformatf("a CQE of function 2 waited %0d cycles behind other functions' translations",
                     iso_max));
  endtask

  // Count only, per vector: vector 1 reaches the count while vector 2 of the same function stays
  // below it, vector 3 has coalescing disabled, and the admin CQ is never coalesced. A masked
  // vector collects its release in the pending bit.
  task automatic test_coal_vectors();
    coal_mode = 1'b1;
    fw_fn_cfg[2].coal_count = 8'd4;
    fw_fn_cfg[2].coal_time = 16'd0;
    fw_fn_cfg[2].coal_disable = 32'h0000_0008;
    for (int v = 0; v < 4; v++) begin
      program_vector(2, v, 64'h0000_0000_fee0_0200 + 64'(16 * v), 32'h0000_0700 + 32'(v), 1'b0);
    end
    create_cq(2, 2, 64'h0000_0000_00a0_0000, 15, 0, 1'b1);
    create_cq(NUM_FUNC + 4, 2, 64'h0000_0000_00b0_0000, 31, 1, 1'b1);
    create_cq(NUM_FUNC + 5, 2, 64'h0000_0000_00c0_0000, 31, 2, 1'b1);
    create_cq(NUM_FUNC + 6, 2, 64'h0000_0000_00d0_0000, 31, 3, 1'b1);
    msg_expected[2][1] = 1;
    msg_expected[2][3] = 3;
    msg_expected[2][0] = 2;
    for (int i = 0; i < 6; i++) send_cqe(NUM_FUNC + 4, NUM_FUNC + 4, 1, i, 0, 0);
    for (int i = 0; i < 3; i++) send_cqe(NUM_FUNC + 5, NUM_FUNC + 5, 2, i, 0, 0);
    for (int i = 0; i < 3; i++) send_cqe(NUM_FUNC + 6, NUM_FUNC + 6, 3, i, 0, 0);
    for (int i = 0; i < 2; i++) send_cqe(2, 2, 0, i, 0, 0);
    drain(2000);
    repeat (500) @(negedge clk);
    if (msg_seen[2][1] != 1 || msg_seen[2][2] != 0 || msg_seen[2][3] != 3 || msg_seen[2][0] != 2)
      fail($sformatf("messages per vector %0d %0d %0d %0d, expected 2 1 0 3", msg_seen[2][0],
                     msg_seen[2][1], msg_seen[2][2], msg_seen[2][3]));
    msg_expected[2][2] = 1;
    send_cqe(NUM_FUNC + 5, NUM_FUNC + 5, 2, 3, 0, 0);
    drain(2000);
    set_vector_mask(2, 1, 1'b1);
    for (int i = 0; i < 2; i++) send_cqe(NUM_FUNC + 4, NUM_FUNC + 4, 1, 10 + i, 0, 0);
    drain(2000);
    pba_model[2][1] = 1'b1;
    check_pba(2);
    set_vector_mask(2, 1, 1'b0);
    drain(2000);
    check_pba(2);
  endtask

  // Time only: each vector's message follows its own first counted CQE by two to three ticks of
  // 400 cycles plus at most one scan lap, and later CQEs of the vector ride on that message
  task automatic test_coal_time();
    longint unsigned first0;
    longint unsigned first1;
    longint unsigned seen0;
    longint unsigned seen1;
    int n;
    int lap;
    lap = NUM_FUNC * 32;
    coal_mode = 1'b1;
    tx_ready_pct = 100;
    fw_fn_cfg[1].coal_count = 8'd0;
    fw_fn_cfg[1].coal_time = 16'd3;
    program_vector(1, 0, 64'h0000_0000_fee0_0300, 32'h0000_0800, 1'b0);
    program_vector(1, 1, 64'h0000_0000_fee0_0310, 32'h0000_0801, 1'b0);
    create_cq(NUM_FUNC + 7, 1, 64'h0000_0000_00e0_0000, 63, 0, 1'b1);
    create_cq(NUM_FUNC + 8, 1, 64'h0000_0000_00f0_0000, 63, 1, 1'b1);
    msg_expected[1][0] = 1;
    msg_expected[1][1] = 1;
    send_cqe(NUM_FUNC + 7, NUM_FUNC + 7, 1, 0, 0, 0);
    first0 = cycle;
    repeat (300) @(negedge clk);
    send_cqe(NUM_FUNC + 8, NUM_FUNC + 8, 2, 0, 0, 0);
    first1 = cycle;
    for (int i = 1; i < 4; i++) begin
      repeat (50) @(negedge clk);
      send_cqe(NUM_FUNC + 7, NUM_FUNC + 7, 1, i, 0, 0);
    end
    seen0 = 0;
    seen1 = 0;
    n = 0;
    while (seen0 == 0 || seen1 == 0) begin
      @(negedge clk);
      if (seen0 == 0 && msg_seen[1][0] != 0) seen0 = cycle;
      if (seen1 == 0 && msg_seen[1][1] != 0) seen1 = cycle;
      if (++n > 5000) fail("time did not release the vectors");
    end
    $display("coal_time: vector 0 after %0d cycles, vector 1 after %0d cycles", seen0 - first0,
             seen1 - first1);
    if (seen0 - first0 < 2 * 400 || seen0 - first0 > 3 * 400 + lap + 80)
      fail($sformatf("vector 0 released %0d cycles after its first CQE", seen0 - first0));
    if (seen1 - first1 < 2 * 400 || seen1 - first1 > 3 * 400 + lap + 80)
      fail($sformatf("vector 1 released %0d cycles after its first CQE", seen1 - first1));
    drain(2000);
  endtask

  // Count only, eight vectors whose counts share one word of the count RAM. Back-to-back CQEs
  // go round robin over the vectors, so every count is read right after the write of its
  // neighbour, and a lost count shows as a missing message.
  task automatic test_coal_lanes();
    coal_mode = 1'b1;
    tx_ready_pct = 100;
    fw_fn_cfg[2].coal_count = 8'd3;
    fw_fn_cfg[2].coal_time = 16'd0;
    fw_fn_cfg[2].coal_disable = '0;
    for (int v = 0; v < 8; v++) begin
      program_vector(2, v, 64'h0000_0000_fee0_0400 + 64'(16 * v), 32'h0000_0900 + 32'(v), 1'b0);
      create_cq(NUM_FUNC + 4 + v, 2, 64'h0000_0000_0100_0000 + 64'(v) * 64'h1_0000, 63, v, 1'b1);
    end
    for (int round = 0; round < 9; round++) begin
      for (int v = 0; v < 8; v++) begin
        if (round % 3 == 2) msg_expected[2][v]++;
        send_cqe(NUM_FUNC + 4 + v, NUM_FUNC + 4 + v, 1, round, 0, 0);
      end
    end
    drain(4000);
    repeat (500) @(negedge clk);
    for (int v = 0; v < 8; v++) begin
      if (msg_seen[2][v] != 3)
        fail($sformatf("vector %0d sent %0d messages after 9 CQEs at a count of 3", v,
                       msg_seen[2][v]));
    end
  endtask

  // Bus mastering of function 1 falls in the middle of its CQE stream. No CQE or message of
  // function 1 is offered later than two cycles after, its other CQEs are held until its reset,
  // and function 2 keeps going.
  task automatic test_bme_cut();
    int unsigned keep;
    int n;
    tx_ready_pct = 60;
    ats_on = 4'b0010;
    program_vector(1, 0, 64'h0000_0000_fee0_0400, 32'h0000_0900, 1'b0);
    create_cq(NUM_FUNC + 9, 1, 64'h0000_0000_0110_0000, 255, 0, 1'b1);
    create_cq(NUM_FUNC + 10, 2, 64'h0000_0000_0120_0000, 255, 0, 1'b0);
    keep = '1;
    for (int i = 0; i < 80; i++) begin
      send_cqe(NUM_FUNC + 9, NUM_FUNC + 9, 1, i, 0, 0);
      send_cqe(NUM_FUNC + 10, NUM_FUNC + 10, 1, i, 0, 0);
      if (i == 30) begin
        @(negedge clk);
        fn_bme[1] = 1'b0;
        bme_low_since[1] = cycle;
        repeat (3) @(negedge clk);
        life_fn_state[1] = FN_FATAL;
        repeat (6) @(negedge clk);
        // A CQE offered before the cutoff may still wait for the port
        if (cpl_tx_valid && !cpl_tx_null && cpl_tx_hdr.func == 1 && cpl_tx_hdr.len_dw == 10'd4)
          keep = cpl_tx_data[31:0];
        foreach (exp_cqe[q]) begin
          if (exp_cqe[q].func == 1 && exp_cqe[q].write && q != keep) begin
            exp_cqe[q].write = 1'b0;
            cqes_expected--;
          end
        end
      end
    end
    n = 0;
    while (cqes_written != cqes_expected) begin
      @(negedge clk);
      if (++n > 5000) fail($sformatf("%0d of %0d CQEs written", cqes_written, cqes_expected));
    end
    // Messages of function 1 not sent before the cutoff are dropped
    repeat (100) @(negedge clk);
    msg_expected[1][0] = msg_seen[1][0];
    drain(5000);
    if (!cpl_fn_busy[1]) fail("function with held CQEs not busy");
    @(negedge clk);
    life_fn_gen[1] = 8'd1;
    life_fn_state[1] = FN_RESET;
    n = 0;
    while (tag_busy != '0) begin
      @(negedge clk);
      if (++n > 2000) fail("held tags not freed after reset");
    end
  endtask

  task automatic final_checks();
    drain(5000);
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int e = 0; e < 4; e++) begin
        if (epoch_out[f][e] != 0)
          fail($sformatf("function %0d epoch %0d count %0d left", f, e, epoch_out[f][e]));
      end
    end
    if (tag_busy != '0) fail("tags left busy");
    if (cpl_fn_busy != '0) fail("busy left set");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%s", seed_text)) seed = seed_from_text(seed_text);
    else seed = 1;
    void'($urandom(seed));
    watchdog_limit = 400000;
    tx_ready_pct = 70;
    atc_ready_pct = 70;
    atc_max_delay = 12;
    atc_reorder = 1'b1;
    ats_on = '0;
    ats_fail = '0;
    iso_on = 1'b0;
    for (int f = 0; f < NUM_FUNC; f++) atc_fn_delay[f] = 0;
    cycle = 0;
    seq_next = 0;
    tag_next = 0;
    tag_busy = '0;
    coal_mode = 1'b0;
    msg_last_cycle = 0;
    for (int q = 0; q < NUM_QUEUE; q++) begin
      sqhd_model[q] = 16'(q * 3);
      cq_model[q].exists = 0;
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      vmask_model[f] = '1;
      pba_model[f]   = '0;
      for (int v = 0; v < 32; v++) begin
        vaddr_model[f][v] = 0;
        vdata_model[f][v] = 0;
        msg_expected[f][v] = 0;
        msg_seen[f][v] = 0;
      end
      for (int e = 0; e < 4; e++) epoch_out[f][e] = 0;
      fatal_seen[f] = 0;
      bme_low_since[f] = 0;
    end
    reset_dut();
    case (test_name)
      "phase_small": test_phase(2);
      "phase_large": begin
        tx_ready_pct   = 100;
        atc_ready_pct  = 100;
        atc_max_delay  = 0;
        atc_reorder    = 1'b0;
        watchdog_limit = 2000000;
        test_phase(65536);
      end
      "back_to_back": test_back_to_back();
      "n_to_1": test_n_to_1();
      "msix": test_msix();
      "stale": test_stale();
      "fatal_hold": test_fatal_hold();
      "xlat_fail": test_xlat_fail();
      "random": test_random();
      "reset_mid": test_reset_mid();
      "coalesce": test_coalesce();
      "xlat_isolate": test_xlat_isolate();
      "xlat_isolate_many": test_xlat_isolate_many();
      "coal_vectors": test_coal_vectors();
      "coal_time": test_coal_time();
      "coal_lanes": test_coal_lanes();
      "bme_cut": test_bme_cut();
      default: fail("unknown test");
    endcase
    final_checks();
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
