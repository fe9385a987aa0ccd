// DMA engine unit testbench, with the PRP engine and models of the host, translation and buffer
`timescale 1ns / 1ps
module tb_dma;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_TAG = 256;
  localparam int unsigned WATCHDOG = 300000;
  localparam logic [63:0] XLATE = 64'h0000_0400_0000_0000;
  localparam int unsigned BUF_BYTES = 1 << 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT wiring
  logic track_dma_xfer_valid;
  logic track_dma_xfer_ready;
  xfer_req_t track_dma_xfer;
  logic track_dma_abort_valid;
  logic [TAG_W-1:0] track_dma_abort_tag;
  logic dma_track_done_valid;
  logic dma_track_done_ready;
  xfer_done_t dma_track_done;
  logic dma_prp_req_valid;
  logic dma_prp_req_ready;
  prp_req_t dma_prp_req;
  logic prp_dma_seg_valid;
  logic prp_dma_seg_ready;
  prp_seg_t prp_dma_seg;
  logic [NUM_XCTX-1:0] dma_prp_ctx_live;
  logic prp_atc_req_valid;
  logic prp_atc_req_ready;
  atc_req_t prp_atc_req;
  logic atc_prp_rsp_valid;
  atc_rsp_t atc_prp_rsp;
  logic prp_atc_rel_valid;
  epoch_rel_t prp_atc_rel;
  logic prp_tx_valid;
  logic prp_tx_ready;
  tx_hdr_t prp_tx_hdr;
  logic [TLP_W-1:0] prp_tx_data;
  logic prp_tx_last;
  logic dma_atc_req_valid;
  logic dma_atc_req_ready;
  atc_req_t dma_atc_req;
  logic atc_dma_rsp_valid;
  atc_rsp_t atc_dma_rsp;
  logic dma_atc_rel_valid;
  epoch_rel_t dma_atc_rel;
  logic dma_tx_rd_valid;
  logic dma_tx_rd_ready;
  tx_hdr_t dma_tx_rd_hdr;
  logic [TLP_W-1:0] dma_tx_rd_data;
  logic dma_tx_rd_last;
  logic dma_tx_wr_valid;
  logic dma_tx_wr_ready;
  tx_hdr_t dma_tx_wr_hdr;
  logic [TLP_W-1:0] dma_tx_wr_data;
  logic dma_tx_wr_last;
  logic rx_prp_cpl_valid;
  logic rx_dma_cpl_valid;
  rx_cpl_t rx_cpl_beat;
  logic tx_rd_drop_valid = 1'b0;
  logic [RD_TAG_W-1:0] tx_rd_drop_tag = '0;
  logic tx_prp_hdr_valid = 1'b0;

  // List reads inside the transmit unit model, and each context's transfer as the PRP engine saw
  // its last chunk request
  typedef struct {
    tx_hdr_t hdr;
    int ctx;
    int xfer;
    longint taken;
  } prp_pipe_t;
  prp_pipe_t prp_pipe[$];
  int ctx_tag[NUM_XCTX];
  bit ctx_ended[NUM_XCTX];
  logic tx_dma_wr_hdr_valid = 1'b0;
  logic tx_dma_wr_hdr_cut = 1'b0;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_DATA_W/8-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;
  logic dma_arb_bytes_valid;
  logic [FUNC_W-1:0] dma_arb_bytes_func;
  logic [12:0] dma_arb_bytes_count;
  logic [NUM_FUNC-1:0] dma_fn_busy;
  logic [NUM_FUNC-1:0] track_dma_fn_light;
  logic [NUM_FUNC-1:0] prp_fn_busy;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0] fn_bme;
  logic [NUM_FUNC-1:0][2:0] fn_mps;
  logic [NUM_FUNC-1:0][2:0] fn_mrrs;
  logic [NUM_FUNC-1:0][15:0] fn_rid;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;
  glb_cfg_t fw_glb_cfg;
  logic [NUM_FUNC-1:0][31:0] regs_fn_cc;

  bnv_dma #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .track_dma_xfer_valid(track_dma_xfer_valid),
      .track_dma_xfer_ready(track_dma_xfer_ready),
      .track_dma_xfer(track_dma_xfer),
      .track_dma_abort_valid(track_dma_abort_valid),
      .track_dma_abort_tag(track_dma_abort_tag),
      .dma_track_done_valid(dma_track_done_valid),
      .dma_track_done_ready(dma_track_done_ready),
      .dma_track_done(dma_track_done),
      .dma_prp_req_valid(dma_prp_req_valid),
      .dma_prp_req_ready(dma_prp_req_ready),
      .dma_prp_req(dma_prp_req),
      .prp_dma_seg_valid(prp_dma_seg_valid),
      .prp_dma_seg_ready(prp_dma_seg_ready),
      .prp_dma_seg(prp_dma_seg),
      .dma_prp_ctx_live(dma_prp_ctx_live),
      .dma_atc_req_valid(dma_atc_req_valid),
      .dma_atc_req_ready(dma_atc_req_ready),
      .dma_atc_req(dma_atc_req),
      .atc_dma_rsp_valid(atc_dma_rsp_valid),
      .atc_dma_rsp(atc_dma_rsp),
      .dma_atc_rel_valid(dma_atc_rel_valid),
      .dma_atc_rel(dma_atc_rel),
      .dma_tx_rd_valid(dma_tx_rd_valid),
      .dma_tx_rd_ready(dma_tx_rd_ready),
      .dma_tx_rd_hdr(dma_tx_rd_hdr),
      .dma_tx_rd_data(dma_tx_rd_data),
      .dma_tx_rd_last(dma_tx_rd_last),
      .dma_tx_wr_valid(dma_tx_wr_valid),
      .dma_tx_wr_ready(dma_tx_wr_ready),
      .dma_tx_wr_hdr(dma_tx_wr_hdr),
      .dma_tx_wr_data(dma_tx_wr_data),
      .dma_tx_wr_last(dma_tx_wr_last),
      .rx_dma_cpl_valid(rx_dma_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .tx_dma_wr_hdr_valid(tx_dma_wr_hdr_valid),
      .tx_dma_wr_hdr_cut(tx_dma_wr_hdr_cut),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .dma_arb_bytes_valid(dma_arb_bytes_valid),
      .dma_arb_bytes_func(dma_arb_bytes_func),
      .dma_arb_bytes_count(dma_arb_bytes_count),
      .dma_fn_busy(dma_fn_busy),
      .track_dma_fn_light(track_dma_fn_light),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fn_bme(fn_bme),
      .fn_mps(fn_mps),
      .fn_mrrs(fn_mrrs),
      .fn_rid(fn_rid),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg)
  );

  bnv_prp #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) u_prp (
      .clk(clk),
      .rst_n(rst_n),
      .dma_prp_req_valid(dma_prp_req_valid),
      .dma_prp_req_ready(dma_prp_req_ready),
      .dma_prp_req(dma_prp_req),
      .prp_dma_seg_valid(prp_dma_seg_valid),
      .prp_dma_seg_ready(prp_dma_seg_ready),
      .prp_dma_seg(prp_dma_seg),
      .dma_prp_ctx_live(dma_prp_ctx_live),
      .prp_atc_req_valid(prp_atc_req_valid),
      .prp_atc_req_ready(prp_atc_req_ready),
      .prp_atc_req(prp_atc_req),
      .atc_prp_rsp_valid(atc_prp_rsp_valid),
      .atc_prp_rsp(atc_prp_rsp),
      .prp_atc_rel_valid(prp_atc_rel_valid),
      .prp_atc_rel(prp_atc_rel),
      .prp_tx_valid(prp_tx_valid),
      .prp_tx_ready(prp_tx_ready),
      .prp_tx_hdr(prp_tx_hdr),
      .prp_tx_data(prp_tx_data),
      .prp_tx_last(prp_tx_last),
      .rx_prp_cpl_valid(rx_prp_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .tx_prp_hdr_valid(tx_prp_hdr_valid),
      .prp_fn_busy(prp_fn_busy),
      .regs_fn_cc(regs_fn_cc),
      .life_fn_gen(life_fn_gen),
      .fn_bme(fn_bme),
      .fn_mrrs(fn_mrrs),
      .fn_rid(fn_rid),
      .fw_glb_cfg(fw_glb_cfg)
  );

  // Read tag table RAM of the host-to-controller mover, on its own at the width of its widest copy
  localparam int unsigned TRAM_DEPTH = DATA_TAG_NUM;
  localparam int unsigned TRAM_WIDTH = 64;
  localparam int unsigned TRAM_ADDR_W = $clog2(TRAM_DEPTH);
  logic tram_rd_en = 1'b0;
  logic [TRAM_ADDR_W-1:0] tram_rd_addr = '0;
  logic [TRAM_WIDTH-1:0] tram_rd_data;
  logic tram_wr_en = 1'b0;
  logic [TRAM_ADDR_W-1:0] tram_wr_addr = '0;
  logic [TRAM_WIDTH-1:0] tram_wr_data = '0;

  bnv_dma_tag_ram #(
      .DEPTH(TRAM_DEPTH),
      .WIDTH(TRAM_WIDTH)
  ) u_tag_ram (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(tram_rd_en),
      .rd_addr(tram_rd_addr),
      .rd_data(tram_rd_data),
      .wr_en(tram_wr_en),
      .wr_addr(tram_wr_addr),
      .wr_data(tram_wr_data)
  );

  string test_name;
  int errors = 0;
  int cycle_count = 0;
  int ready_pct = 80;

  function automatic int unsigned rnd(int unsigned n);
    return (n == 0) ? 0 : ($urandom() % n);
  endfunction

  function automatic bit coin(int pct);
    return ($urandom() % 100) < pct;
  endfunction

  task automatic fail(string why);
    errors++;
    if (errors < 12) $display("ERROR %0t: %s", $time, why);
  endtask

  // Ready signals change only at clock edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_atc_req_ready <= 1'b0;
      dma_atc_req_ready <= 1'b0;
      prp_tx_ready <= 1'b0;
      dma_tx_rd_ready <= 1'b0;
      axi_arready <= 1'b0;
      axi_awready <= 1'b0;
      axi_wready <= 1'b0;
      dma_track_done_ready <= 1'b0;
    end else begin
      prp_atc_req_ready <= coin(ready_pct);
      dma_atc_req_ready <= coin(ready_pct);
      prp_tx_ready <= coin(ready_pct) && (prp_pipe.size() < 2);
      dma_tx_rd_ready <= coin(ready_pct);
      axi_arready <= coin(ready_pct);
      axi_awready <= coin(ready_pct);
      axi_wready <= coin(ready_pct);
      dma_track_done_ready <= coin(ready_pct);
    end
  end

  // Host memory, bytes, and its image before the run with lists included
  logic [7:0] hmem [longint unsigned];
  logic [7:0] hinit[longint unsigned];
  logic [7:0] hexp [longint unsigned];

  function automatic logic [7:0] hbyte(longint unsigned a);
    if (hmem.exists(a)) return hmem[a];
    return 8'(a * 7 + 3);
  endfunction

  function automatic logic [63:0] hqword(longint unsigned a);
    logic [63:0] v;
    for (int i = 0; i < 8; i++) v[8*i+:8] = hbyte(a + i);
    return v;
  endfunction

  function automatic void hset_qword(longint unsigned a, logic [63:0] v);
    for (int i = 0; i < 8; i++) begin
      hmem[a+i]  = v[8*i+:8];
      hinit[a+i] = v[8*i+:8];
    end
  endfunction

  // Data buffer behind AXI
  logic [7:0] bmem[BUF_BYTES];
  logic [7:0] bexp[BUF_BYTES];

  // Stop and error races on one command (tag 0). Data translations take 30 cycles, and the cache
  // model fails a translation of a function that is in reset when the answer is due, as the cache
  // drops the misses of such a function. The stop comes 3 cycles after its trigger.
  localparam int STOP_XLATE_DELAY = 30;
  localparam int STOP_CPL_DELAY = 30;
  localparam int STOP_AFTER = 3;
  typedef enum {
    STOP_NONE,
    STOP_RESET_XLATE,
    STOP_ABORT_XLATE,
    STOP_ABORT_CPL,
    STOP_ERROR_ABORT
  } stop_kind_e;
  stop_kind_e stop_kind = STOP_NONE;
  int stop_trigger = -1;
  int stop_cycle = -1;
  int stop_fail_cycle = -1;

  // Translation model shared by both clients
  longint unsigned refuse_page = '1;
  int xl_open = 0;
  typedef struct {
    bit is_dma;
    atc_req_t req;
    int delay;
  } xl_t;
  xl_t xl_q[$];
  int xl_due;

  // Translations held: functions 0 to 2 miss on every data page for HOLD_MISS_DELAY cycles and
  // fill all 16 contexts at their limit of 6. Function 3 sends one 4 KiB XFER at a time from
  // HOLD_START on, and each must end within HOLD_LIMIT cycles of being offered, which is far less
  // than the misses' round trip.
  localparam int HOLD_MISS_FUNCS = 3;
  localparam int HOLD_MISS_DELAY = 3000;
  localparam int HOLD_START = 600;
  localparam int HOLD_LIMIT = 600;
  localparam int HOLD_COUNT = 6;
  localparam int HOLD_FIRST_F3 = 8 * HOLD_MISS_FUNCS;
  // A parked transfer is aborted at HOLD_ABORT_CYCLE. In the reset variant, the function of another
  // parked transfer is reset at HOLD_RESET_CYCLE, and it must be idle within HOLD_RESET_LIMIT cycles
  // although the other missing functions keep their contexts.
  localparam int HOLD_ABORT_CYCLE = 1500;
  localparam int HOLD_RESET_CYCLE = 1800;
  localparam int HOLD_RESET_LIMIT = 300;
  bit hold_reset_test = 0;
  int hold_reset_idle = -1;
  int hold_abort_tag = -1;
  int hold_reset_func = -1;
  int hold_parks = 0;
  int hold_resumes = 0;
  int hold_resume_mid = 0;
  int hold_ends = 0;
  bit hold_test = 0;
  bit hold_f3_open = 0;
  int hold_f3_next = HOLD_START;
  int hold_f3_start = 0;
  int hold_f3_done = 0;
  int hold_worst = 0;

  function automatic bit serial_release(int i);
    if (!serial_test || cmds[i].func != serial_func) return 1;
    return !serial_open;
  endfunction

  always @(posedge clk) begin
    if (serial_test && rst_n && dma_track_done_valid && dma_track_done_ready) begin
      int t;
      t = int'(dma_track_done.tag);
      if (t < cmds.size() && cmds[t].func == serial_func) serial_open = 0;
    end
  end

  function automatic bit hold_release(int i);
    if (!hold_test || cmds[i].func != 3) return 1;
    return !hold_f3_open && cycle_count >= hold_f3_next;
  endfunction


  always @(posedge clk) begin
    atc_prp_rsp_valid <= 1'b0;
    atc_dma_rsp_valid <= 1'b0;
    if (rst_n) begin
      xl_t x;
      if (prp_atc_req_valid && prp_atc_req_ready) begin
        x.is_dma = 0;
        x.req = prp_atc_req;
        x.delay = rnd(6);
        xl_q.push_back(x);
      end
      if (dma_atc_req_valid && dma_atc_req_ready) begin
        x.is_dma = 1;
        x.req = dma_atc_req;
        x.delay = (stop_kind != STOP_NONE) ? STOP_XLATE_DELAY : rnd(6);
        if (hold_test && int'(dma_atc_req.func) < HOLD_MISS_FUNCS) x.delay = HOLD_MISS_DELAY;
        xl_q.push_back(x);
        if ((stop_kind inside {STOP_RESET_XLATE, STOP_ABORT_XLATE}) && stop_trigger < 0)
          stop_trigger = cycle_count;
      end
      if (prp_atc_rel_valid) xl_open--;
      if (dma_atc_rel_valid) xl_open--;
      foreach (xl_q[i]) if (xl_q[i].delay > 0) xl_q[i].delay--;
      // The cache drops the misses of a function in reset
      if (hold_test)
        foreach (xl_q[i])
        if (life_fn_state[xl_q[i].req.func] == FN_RESET && xl_q[i].delay > 20)
          xl_q[i].delay = rnd(20);
      // Answers leave in order, except in the hold test, where a hit passes the slow misses
      xl_due = (xl_q.size() > 0 && xl_q[0].delay == 0) ? 0 : -1;
      if (hold_test) foreach (xl_q[i]) if (xl_due < 0 && xl_q[i].delay == 0) xl_due = i;
      if (xl_due >= 0) begin
        atc_rsp_t r;
        bit ok;
        x = xl_q[xl_due];
        xl_q.delete(xl_due);
        ok = (longint'(x.req.page) != refuse_page) &&
            !(((stop_kind != STOP_NONE) || hold_test) && (life_fn_state[x.req.func] == FN_RESET));
        if (x.is_dma && !ok && stop_fail_cycle < 0) begin
          stop_fail_cycle = cycle_count;
          if (stop_kind == STOP_ERROR_ABORT) stop_trigger = cycle_count;
        end
        r.id = x.req.id;
        r.page = x.req.page ^ PAGE_W'(XLATE >> 12);
        r.at = 1'b1;
        r.ok = ok;
        r.epoch = 2'd2;
        if (ok) xl_open++;
        if (x.is_dma) begin
          atc_dma_rsp_valid <= 1'b1;
          atc_dma_rsp <= r;
        end else begin
          atc_prp_rsp_valid <= 1'b1;
          atc_prp_rsp <= r;
        end
      end
    end
  end

  // Transmit side: MWr land in host memory, MRd become pending reads
  typedef struct {
    logic [7:0] tag;
    longint unsigned addr;
    int bytes;
    int sent;
    int wait_cycles;
    logic [15:0] rid;
    bit is_prp;
    bit ur;
  } read_t;
  read_t reads[$];
  int delay_first_data_read = 0;
  int quar_wait = 0;
  bit quar_checked = 0;
  int data_reads_seen = 0;
  // Byte shares: MWr payload per function in a window of the backlogged run
  bit share_test = 0;
  longint share_moved = 0;
  longint share_win[NUM_FUNC];
  bit share_backlog_lost = 0;
  localparam longint SHARE_START = 256 * 1024;
  localparam longint SHARE_END = SHARE_START + 1024 * 1024;
  // Serial share: one function sends its next XFER only after the XFER_DONE of the one before
  localparam int SERIAL_CMDS = 32;
  localparam int SERIAL_XFERS = 8;
  localparam longint SERIAL_START = 256 * 1024;
  localparam longint SERIAL_END = SERIAL_START + 2048 * 1024;
  bit serial_test = 0;
  bit serial_light = 0;
  bit serial_split = 0;
  int serial_func = 3;
  bit serial_open = 0;
  longint serial_moved = 0;
  longint serial_win[NUM_FUNC];
  int serial_left[NUM_FUNC];
  bit serial_short[NUM_FUNC];
  int reads_4k = 0;
  bit wr_in_tlp = 0;
  tx_hdr_t wr_hdr;
  int wr_dw_done = 0;
  int mwr_count = 0;
  // Transmit port model: the header of each MWr is sent or cut some cycles after its first beat,
  // and no further beat is taken meanwhile
  bit hdr_pend = 0;
  int hdr_wait = 0;
  bit wr_cut = 0;
  int wr_cuts = 0;
  bit txwr_stall_test = 0;
  // Ready share of the write port, when it differs from the other ports
  int tx_wr_pct = 0;
  typedef struct {
    longint unsigned addr;
    logic [7:0] data;
  } wr_byte_t;
  wr_byte_t wr_buf[$];
  longint unsigned bytes_reported[NUM_FUNC];
  longint unsigned bytes_moved[NUM_FUNC];


  localparam int BME_OFF_CYCLE = 800;
  localparam int BME_FATAL_CYCLE = 1100;
  bit cut_test = 0;
  bit cut_read_held = 0;
  // Completer knobs: data reads answered at once, completions split at every RCB boundary, and
  // the next completion of a read following its previous one without a gap
  bit mrd_fast = 0;
  int cpl_rcb_pct = 50;
  int cpl_follow_pct = 0;
  int cpl_follow_tag = -1;

  // Transmit unit model for list reads. A read waits in the hold and output registers (two at
  // most) for at least two cycles and a free port, and is reported as it leaves for the host. It
  // must leave before the XFER_DONE of its transfer is taken.
  always @(posedge clk) begin
    tx_prp_hdr_valid <= 1'b0;
    if (rst_n && prp_pipe.size() > 0 && ($time - prp_pipe[0].taken) >= 4 && coin(ready_pct)) begin
      prp_pipe_t p;
      p = prp_pipe.pop_front();
      tx_prp_hdr_valid <= 1'b1;
      if (ctx_tag[p.ctx] == p.xfer && ctx_ended[p.ctx]) begin
        fail($sformatf("list read of context %0d at %h left TX after the XFER_DONE of tag %0d",
                       p.ctx, p.hdr.addr, p.xfer));
      end
      take_mrd(p.hdr, 1);
    end
  end

  task automatic take_mrd(tx_hdr_t h, bit is_prp);
    read_t r;
    r.tag = h.tag;
    r.addr = h.at ? (h.addr ^ XLATE) : h.addr;
    r.bytes = (h.len_dw == 0) ? 4096 : h.len_dw * 4;
    r.sent = 0;
    r.wait_cycles = (mrd_fast && !is_prp) ? 0 : 4 + rnd(40);
    r.rid = fn_rid[h.func];
    r.is_prp = is_prp;
    r.ur = 0;
    // Data reads of the completion error race stay open past the abort and end with UR
    if (stop_kind == STOP_ABORT_CPL && !is_prp) begin
      r.wait_cycles = STOP_CPL_DELAY;
      r.ur = 1;
      if (stop_trigger < 0) stop_trigger = cycle_count;
    end
    // Function 1's reads stay open long enough to be cut in the cut test, and its first data read
    // is held past the cut, so every seed has a read to cut
    if (cut_test && h.func == 1) begin
      r.wait_cycles = 100 + rnd(300);
      if (!is_prp && !cut_read_held && cycle_count < BME_OFF_CYCLE) begin
        r.wait_cycles = BME_OFF_CYCLE - cycle_count + 10 + rnd(300);
        cut_read_held = 1;
      end
    end
    if (!h.at) fail("read without translated address");
    if ((h.addr % 4096) + r.bytes > 4096) fail("read crosses 4 KiB");
    if (!is_prp) begin
      if (h.tag < 96) fail("data read tag out of range");
      if (r.bytes > (128 << fn_mrrs[h.func])) fail("data read above MRRS");
      if (delay_first_data_read > 0 && data_reads_seen == 0) r.wait_cycles = delay_first_data_read;
      data_reads_seen++;
      if (r.bytes == 4096) reads_4k++;
      bytes_moved[h.func] += r.bytes;
      // Function 0's first data read never gets its completion
      if (lost_test && h.func == 0 && lost_cycle < 0) begin
        lost_cycle = cycle_count;
        return;
      end
    end
    foreach (reads[i])
      if (reads[i].tag == r.tag) fail($sformatf("tag %0d reused while open", r.tag));
    reads.push_back(r);
  endtask

  always @(posedge clk) begin
    tx_dma_wr_hdr_valid <= 1'b0;
    if (!rst_n) dma_tx_wr_ready <= 1'b0;
    if (rst_n) begin
      if (prp_tx_valid && prp_tx_ready) begin
        prp_pipe_t p;
        p.hdr = prp_tx_hdr;
        p.ctx = int'(u_prp.tx_ctx_q);
        p.xfer = ctx_tag[p.ctx];
        p.taken = $time;
        prp_pipe.push_back(p);
      end
      if (dma_tx_rd_valid && dma_tx_rd_ready) take_mrd(dma_tx_rd_hdr, 0);
      if (dma_tx_wr_valid && dma_tx_wr_ready) begin
        int n;
        if (!wr_in_tlp) begin
          wr_hdr = dma_tx_wr_hdr;
          wr_dw_done = 0;
          wr_in_tlp = 1;
          hdr_pend = 1;
          hdr_wait = (ready_pct == 100 || coin(70)) ? 0 : 1 + rnd(3);
          // A TX stall holds the MWr taken just before bus mastering drops until after the drop
          if (txwr_stall_test && cycle_count >= BME_OFF_CYCLE - 40 && cycle_count <= BME_OFF_CYCLE)
            hdr_wait = BME_OFF_CYCLE + 2 - cycle_count + rnd(4);
          wr_cut = 0;
          wr_buf = {};
          if (wr_hdr.kind != TX_MWR) fail("write client sent a non-MWr");
          if (!wr_hdr.at) fail("MWr without translated address");
          if ((wr_hdr.addr % 4096) + wr_hdr.len_dw * 4 > 4096) fail("MWr crosses 4 KiB");
          if (wr_hdr.len_dw * 4 > (128 << fn_mps[wr_hdr.func])) fail("MWr above MPS");
          if (wr_hdr.epoch_release) xl_open--;
        end
        n = int'(wr_hdr.len_dw) - wr_dw_done;
        if (n > 16) n = 16;
        if (!share_test) begin
          for (int d = 0; d < n; d++) begin
            for (int b = 0; b < 4; b++) begin
              wr_byte_t w;
              w.addr = (wr_hdr.addr ^ XLATE) + 4 * (wr_dw_done + d) + b;
              w.data = dma_tx_wr_data[32*d+8*b+:8];
              if (hdr_pend) wr_buf.push_back(w);
              else if (!wr_cut) hmem[w.addr] = w.data;
            end
          end
        end
        wr_dw_done += n;
        if (dma_tx_wr_last) begin
          if (wr_dw_done != int'(wr_hdr.len_dw)) fail("MWr payload length differs from header");
          wr_in_tlp = 0;
          mwr_count++;
          bytes_moved[wr_hdr.func] += wr_hdr.len_dw * 4;
          if (serial_test) begin
            if (serial_moved >= SERIAL_START && serial_moved < SERIAL_END)
              serial_win[wr_hdr.func] += wr_hdr.len_dw * 4;
            serial_moved += wr_hdr.len_dw * 4;
            // A function with nothing left to send at the window's end was not backlogged
            if (serial_moved >= SERIAL_END && serial_moved - wr_hdr.len_dw * 4 < SERIAL_END) begin
              for (int f = 0; f < NUM_FUNC; f++) serial_short[f] = (serial_left[f] == 0);
            end
          end
          if (share_test) begin
            if (share_moved >= SHARE_START && share_moved < SHARE_END)
              share_win[wr_hdr.func] += wr_hdr.len_dw * 4;
            share_moved += wr_hdr.len_dw * 4;
            // Every function must still have work queued when the window closes
            if (share_moved >= SHARE_END && share_moved - wr_hdr.len_dw * 4 < SHARE_END) begin
              // More open XFERs than contexts means at least one waits in the queue
              for (int f = 0; f < NUM_FUNC; f++) begin
                int open_count;
                open_count = 0;
                foreach (cmds[c])
                if (cmds[c].func == f && (cmds[c].open || cmds[c].xfer_lens.size() > 0))
                  open_count++;
                if (open_count <= NUM_XCTX) share_backlog_lost = 1;
              end
            end
          end
        end
      end
      if (dma_arb_bytes_valid) bytes_reported[dma_arb_bytes_func] += dma_arb_bytes_count;

      // Header sent, or cut when the function has had bus mastering low since the previous cycle
      if (hdr_pend) begin
        if (hdr_wait > 0) hdr_wait--;
        else begin
          hdr_pend = 0;
          wr_cut   = !fn_bme[wr_hdr.func];
          tx_dma_wr_hdr_valid <= 1'b1;
          tx_dma_wr_hdr_cut   <= wr_cut;
          if (wr_cut) note_wr_cut(wr_hdr.addr ^ XLATE);
          else foreach (wr_buf[i]) hmem[wr_buf[i].addr] = wr_buf[i].data;
          wr_buf = {};
        end
      end
      dma_tx_wr_ready <= coin((tx_wr_pct > 0) ? tx_wr_pct : ready_pct) && !hdr_pend;
    end
  end

  // A cut MWr must belong to a transfer that has not been answered yet
  task automatic note_wr_cut(longint unsigned a);
    wr_cuts++;
    foreach (cmds[c]) begin
      if (!cmds[c].to_ctrl) begin
        foreach (cmds[c].ptrs[k]) begin
          if (a >= cmds[c].ptrs[k] && a < cmds[c].ptrs[k] + page_bytes(cmds[c].func)) begin
            if (!cmds[c].open) fail($sformatf("MWr of tag %0d cut after its XFER_DONE", c));
            cmds[c].wr_cut = 1;
          end
        end
      end
    end
  endtask

  // Completer: 64-byte RCB splits, completions of different tags in any order
  int rx_read = -1;
  int rx_chunk = 0;
  int rx_chunk_sent = 0;
  int cpl_delay_pct = 20;
  bit rate_check = 0;
  bit reset_test = 0;
  int fail_count_fn[NUM_FUNC];

  // Bus mastering of function 1 is cleared in mid-traffic, and the function turns fatal later
  bit bme_test = 0;
  int bme_last_tlp = -1;
  int bme_late_tlps = 0;
  bit [2:0] bme_presented = '0;
  always @(posedge clk) begin
    if (bme_test && cycle_count == BME_OFF_CYCLE) fn_bme[1] <= 1'b0;
    // A request offered in the first cycle after the clear was decided before it, and the handshake
    // rule holds it until taken
    if (bme_test && cycle_count == BME_OFF_CYCLE + 1) begin
      bme_presented[0] = dma_tx_rd_valid && dma_tx_rd_hdr.func == 1;
      bme_presented[1] = dma_tx_wr_valid && !wr_in_tlp && dma_tx_wr_hdr.func == 1;
      bme_presented[2] = prp_tx_valid && prp_tx_hdr.func == 1;
    end
    if (bme_test && cycle_count == BME_FATAL_CYCLE) life_fn_state[1] <= FN_FATAL;
    if (bme_test && rst_n && !fn_bme[1]) begin
      bit [2:0] start;
      start[0] = dma_tx_rd_valid && dma_tx_rd_ready && dma_tx_rd_hdr.func == 1;
      start[1] = dma_tx_wr_valid && dma_tx_wr_ready && !wr_in_tlp && dma_tx_wr_hdr.func == 1;
      start[2] = prp_tx_valid && prp_tx_ready && prp_tx_hdr.func == 1;
      for (int k = 0; k < 3; k++) begin
        if (start[k] && bme_presented[k]) begin
          start[k] = 1'b0;
          bme_presented[k] = 1'b0;
        end
      end
      if (start != '0) begin
        bme_last_tlp = cycle_count;

        bme_late_tlps++;
      end
    end
  end

  // Reads of function 1 still unanswered when bus mastering drops are cut at TX and reported by
  // tag, one per cycle. With the read timeout out of reach, a cut read not ended at once hangs.
  int cut_reads = 0;
  logic [7:0] cut_tags[$];
  always @(posedge clk) begin
    tx_rd_drop_valid <= 1'b0;
    if (cut_test && rst_n && cycle_count == BME_OFF_CYCLE + 2) begin
      for (int i = reads.size() - 1; i >= 0; i--) begin
        if (reads[i].rid == fn_rid[1] && reads[i].sent == 0 && i != rx_read && !reads[i].is_prp)
        begin
          cut_tags.push_back(reads[i].tag);
          reads.delete(i);
          if (rx_read > i) rx_read--;
        end
      end
    end
    if (cut_test && rst_n && cut_tags.size() != 0) begin
      tx_rd_drop_valid <= 1'b1;
      tx_rd_drop_tag   <= cut_tags.pop_front();
      cut_reads++;
    end
  end

  // Context limits: contexts held per function, counted from the context table
  bit xctx_test = 0;
  int xctx_max[NUM_FUNC];
  always @(posedge clk) begin
    if (xctx_test && rst_n) begin
      int used[NUM_FUNC];
      for (int f = 0; f < NUM_FUNC; f++) used[f] = 0;
      for (int c = 0; c < NUM_XCTX; c++) if (dut.busy_q[c]) used[dut.xfer_q[c].func]++;
      for (int f = 0; f < NUM_FUNC; f++) begin
        int limit;
        limit = (fw_fn_cfg[f].xctx_limit == 0) ? 1 : int'(fw_fn_cfg[f].xctx_limit);
        if (used[f] > limit)
          fail($sformatf("function %0d holds %0d contexts, limit %0d", f, used[f], limit));
        if (used[f] > xctx_max[f]) xctx_max[f] = used[f];
      end
    end
  end

  // Function 0 starts a reset with XFERs queued while the other functions hold every context
  localparam int unsigned FLUSH_CYCLE = 800;
  localparam int unsigned FLUSH_LIMIT = 200;
  bit flush_test = 0;
  bit flush_queued = 0;
  bit flush_others_busy = 0;
  int flush_idle = -1;
  always @(posedge clk) begin
    if (flush_test && cycle_count == FLUSH_CYCLE) begin
      flush_queued = dut.fn_queued[0];
      life_fn_state[0] <= FN_RESET;
      life_fn_gen[0] <= life_fn_gen[0] + 1'b1;
    end
    if (flush_test && cycle_count > FLUSH_CYCLE + 1 && flush_idle < 0 && !dma_fn_busy[0]) begin
      flush_idle = cycle_count;
      flush_others_busy = (dma_fn_busy[NUM_FUNC-1:1] != '0);
    end
  end

  // The stop of a race test: a reset of function 0, or an abort of tag 0
  always @(posedge clk) begin
    if (stop_trigger >= 0 && stop_cycle < 0 && cycle_count == stop_trigger + STOP_AFTER) begin
      stop_cycle = cycle_count;
      if (stop_kind == STOP_RESET_XLATE) begin
        life_fn_state[0] <= FN_RESET;
        life_fn_gen[0] <= life_fn_gen[0] + 1'b1;
      end else begin
        abort_pending_tag = 0;
        abort_wait = 0;
      end
    end
  end

  // Function 2 turns fatal and function 3 starts a reset, both in mid-traffic
  always @(posedge clk) begin
    if (reset_test && cycle_count == 600) begin
      life_fn_state[2] <= FN_FATAL;
      life_fn_gen[3]   <= life_fn_gen[3] + 1'b1;
    end
  end
  longint rate_first = -1;
  longint rate_last = 0;
  longint rate_beats = 0;
  int beat_cycle[$];

  // Data beats on the busy side of each direction: MWr payload, or AXI write beats
  always @(posedge clk) begin
    if (rst_n && ((dma_tx_wr_valid && dma_tx_wr_ready) || (axi_wvalid && axi_wready))) begin
      if (rate_first < 0) rate_first = cycle_count;
      rate_last = cycle_count;
      rate_beats++;
      beat_cycle.push_back(cycle_count);
    end
  end

  // Read tag table ports of the host-to-controller mover: each must see accesses in consecutive
  // cycles, and a read of a word in the cycle it is written. The completion copy is read by the
  // first beat of every completion, the writer copy by every pick, and the sweep copy every cycle.
  bit port_test = 0;

  // Transfer queue RAM: each popped XFER must equal the one taken for its tag. The bench counts
  // pops in the second cycle after their tag was taken (a read right after the write) and
  // intake in consecutive cycles.
  bit queue_test = 0;
  xfer_req_t queue_taken[int];
  int queue_take_cycle[int];
  int queue_rd_after_wr = 0;
  int queue_take_b2b = 0;
  int queue_pop_b2b = 0;
  int queue_pops = 0;
  bit queue_prev_take = 0;
  int queue_prev_pop = -10;
  always @(posedge clk) begin
    if (queue_test && rst_n) begin
      if (dut.u_queue.pop_valid) begin
        int t;
        t = int'(dut.u_queue.pop_xfer.tag);
        queue_pops++;
        if (!queue_taken.exists(t)) fail($sformatf("queue popped tag %0d that was never taken", t));
        else if (dut.u_queue.pop_xfer != queue_taken[t])
          fail($sformatf("queue returned another XFER for tag %0d", t));
        if (queue_take_cycle.exists(t) && (cycle_count - queue_take_cycle[t] == 2))
          queue_rd_after_wr++;
        if (cycle_count - queue_prev_pop == 2) queue_pop_b2b++;
        queue_prev_pop = cycle_count;
      end
      if (track_dma_xfer_valid && track_dma_xfer_ready) begin
        queue_taken[int'(track_dma_xfer.tag)] = track_dma_xfer;
        queue_take_cycle[int'(track_dma_xfer.tag)] = cycle_count;
        if (queue_prev_take) queue_take_b2b++;
      end
      queue_prev_take = track_dma_xfer_valid && track_dma_xfer_ready;
    end
  end
  int port_cpl_rd_b2b = 0;
  int port_recv_wr_b2b = 0;
  int port_recv_same = 0;
  int port_wr_rd_b2b = 0;
  int port_take_b2b = 0;
  int port_time_same = 0;
  int port_axi_b2b = 0;
  int port_rec_gap_min = 1 << 30;
  int take_cycle_of_tag[int];
  bit prev_cin_rd = 0;
  bit prev_c0_write = 0;
  bit prev_pick = 0;
  bit [1:0] prev_take = '0;
  bit prev_wlast = 0;
  always @(posedge clk) begin
    if (port_test && rst_n) begin
      if (dut.u_h2c.cin_rd_en && prev_cin_rd) port_cpl_rd_b2b++;
      if (dut.u_h2c.c0_write && prev_c0_write) port_recv_wr_b2b++;
      if (dut.u_h2c.cin_rd_en && dut.u_h2c.c0_write && (dut.u_h2c.cin_rd_tag == dut.u_h2c.c0_tag))
        port_recv_same++;
      if (dut.u_h2c.wr_pick_go && prev_pick) port_wr_rd_b2b++;
      if (dut.u_h2c.p2_take && prev_take[1]) port_take_b2b++;
      if (dut.u_h2c.time_wr_en && (dut.u_h2c.time_wr_addr == dut.u_h2c.sweep_q)) port_time_same++;
      if (axi_wvalid && axi_wready && prev_wlast) port_axi_b2b++;
      if (dut.u_h2c.cin_rd_en && take_cycle_of_tag.exists(int'(dut.u_h2c.cin_rd_tag))) begin
        int gap;
        gap = cycle_count - take_cycle_of_tag[int'(dut.u_h2c.cin_rd_tag)];
        if (gap < port_rec_gap_min) port_rec_gap_min = gap;
        take_cycle_of_tag.delete(int'(dut.u_h2c.cin_rd_tag));
      end
      if (dut.u_h2c.p2_take) take_cycle_of_tag[int'(dut.u_h2c.tag_free)] = cycle_count;
      prev_cin_rd = dut.u_h2c.cin_rd_en;
      prev_c0_write = dut.u_h2c.c0_write;
      prev_pick = dut.u_h2c.wr_pick_go;
      prev_take = {prev_take[0], dut.u_h2c.p2_take};
      prev_wlast = axi_wvalid && axi_wready && axi_wlast;
    end
  end

  // Unloaded latencies of the mover: from a context's first offer to its MRd, and from the last
  // completion beat of the first finished read to its AXI burst. The planner decides a take two
  // stages after its pick and registers the MRd, and the writer reads the picked read's record
  // from RAM before it starts the burst.
  localparam int MRD_LATENCY_MAX = 3;
  localparam int AW_LATENCY_MAX = 4;
  bit lat_test = 0;
  int lat_offer = -1;
  int lat_mrd = -1;
  int lat_cpl_done = -1;
  int lat_aw = -1;
  always @(posedge clk) begin
    if (lat_test && rst_n) begin
      if (lat_offer < 0 && dut.u_h2c.offer != '0) lat_offer = cycle_count;
      if (lat_mrd < 0 && dma_tx_rd_valid) lat_mrd = cycle_count;
      // A completion whose byte count fits in its own payload ends its read
      if (lat_cpl_done < 0 && rx_dma_cpl_valid && rx_cpl_beat.last &&
          (((rx_cpl_beat.byte_count == 0) ? 4096 : int'(rx_cpl_beat.byte_count)) <=
           4 * ((rx_cpl_beat.len_dw == 0) ? 1024 : int'(rx_cpl_beat.len_dw))))
        lat_cpl_done = cycle_count;
      if (lat_aw < 0 && axi_awvalid) lat_aw = cycle_count;
    end
  end

  // Express ring: function 1 reads 4 KiB at a time to the host, first alone and then while
  // function 0 keeps its contexts busy with 16 KiB reads that fill the bulk ring. Each of function
  // 1's transfers may take longer beside function 0 only by the bulk MWr that the express ring
  // lets through (one per four of its 16 MWr, and one already under way), each about 8 cycles
  // at this port's ready share, and by the few bulk reads that share the buffer with it.
  localparam int EXPRESS_ALONE = 8;
  localparam int EXPRESS_BESIDE = 24;
  localparam int EXPRESS_MARGIN = 48;
  // In the serial case function 0 sends one 4 KiB XFER at a time instead, so its transfers are lone
  // and take the express ring too, while its other commands keep it from being light
  localparam int EXPRESS_SERIAL_CMDS = 96;
  bit express_test = 0;
  bit express_serial = 0;
  bit express_f1_open = 0;
  int express_f1_next = 0;
  int express_f1_start = 0;
  int express_f1_done = 0;
  int express_loaded = 0;
  int express_alone_worst = 0;
  int express_beside_worst = 0;

  // Function 1's commands come first, so its tags are the lowest. Function 0 waits for function
  // 1's runs alone, and function 1 sends its next XFER 20 to 100 cycles after the last one ended
  function automatic bit express_release(int i);
    if (!express_test) return 1;
    if (cmds[i].func == 0) begin
      if (express_serial)
        foreach (cmds[k]) if (cmds[k].func == 0 && cmds[k].open) return 0;
      return express_f1_done >= EXPRESS_ALONE;
    end
    return !express_f1_open && cycle_count >= express_f1_next;
  endfunction

  always @(posedge clk) begin
    if (express_test && rst_n) begin
      if (track_dma_xfer_valid && track_dma_xfer_ready && track_dma_xfer.func == 1) begin
        int busy0;
        busy0 = 0;
        foreach (cmds[i]) if (cmds[i].func == 0 && cmds[i].open) busy0++;
        if (busy0 >= (express_serial ? 1 : 3)) express_loaded++;
        express_f1_start = cycle_count;
      end
      if (dma_track_done_valid && dma_track_done_ready && express_f1_open &&
          int'(dma_track_done.tag) < EXPRESS_ALONE + EXPRESS_BESIDE) begin
        int took;
        took = cycle_count - express_f1_start;
        if (express_f1_done < EXPRESS_ALONE) begin
          if (took > express_alone_worst) express_alone_worst = took;
        end else if (took > express_beside_worst) express_beside_worst = took;
        express_f1_done++;
        express_f1_open = 0;
        express_f1_next = cycle_count + 20 + rnd(81);
      end
    end
  end

  // Lost completion: function 1 moves 8 KiB at a time in both directions, first alone and then
  // while the only completion of one read of function 0 is lost and waits for READ_TIMEOUT. Each
  // of function 1's transfers started during that wait must end within LOST_MARGIN cycles of its
  // worst alone.
  localparam int LOST_ALONE = 8;
  localparam int LOST_F1 = 40;
  localparam int LOST_MIN_BESIDE = 8;
  localparam int LOST_MARGIN = 100;
  localparam int LOST_TIMEOUT = 4000;
  bit lost_test = 0;
  bit lost_f1_open = 0;
  int lost_f1_next = 0;
  int lost_f1_start = 0;
  int lost_f1_done = 0;
  int lost_cycle = -1;
  int lost_fail_cycle = -1;
  int lost_beside = 0;
  int lost_alone_worst = 0;
  int lost_beside_worst = 0;

  function automatic bit lost_release(int i);
    if (!lost_test) return 1;
    if (cmds[i].func == 0) return lost_f1_done >= LOST_ALONE;
    return !lost_f1_open && cycle_count >= lost_f1_next;
  endfunction

  always @(posedge clk) begin
    if (lost_test && rst_n) begin
      if (track_dma_xfer_valid && track_dma_xfer_ready && track_dma_xfer.func == 1)
        lost_f1_start = cycle_count;
      if (dma_track_done_valid && dma_track_done_ready) begin
        if (int'(dma_track_done.tag) == LOST_F1) lost_fail_cycle = cycle_count;
        else if (lost_f1_open) begin
          int took;
          took = cycle_count - lost_f1_start;
          if (lost_f1_done < LOST_ALONE) begin
            if (took > lost_alone_worst) lost_alone_worst = took;
          end else if (lost_cycle >= 0 && lost_f1_start >= lost_cycle &&
                       (lost_fail_cycle < 0 || lost_f1_start < lost_fail_cycle)) begin
            lost_beside++;
            if (took > lost_beside_worst) lost_beside_worst = took;
          end
          lost_f1_done++;
          lost_f1_open = 0;
          lost_f1_next = cycle_count + 20 + rnd(81);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (hold_test && rst_n) begin
      if (dut.u_park.park_valid) hold_parks++;
      if (dut.u_park.resume_valid) begin
        hold_resumes++;
        if (dut.u_park.resume_data.req_pos < dut.u_park.resume_data.xfer.length) hold_resume_mid++;
      end
      if (dut.u_park.end_valid && dut.u_park.end_ready) hold_ends++;
      if (cycle_count == HOLD_ABORT_CYCLE) begin
        for (int e = 0; e < 64; e++)
        if (hold_abort_tag < 0 && dut.u_park.parked_q[e]) hold_abort_tag = int'(dut.u_park.tag_q[e]);
        if (hold_abort_tag < 0) fail("no transfer parked when the abort is due");
        else begin
          abort_pending_tag = hold_abort_tag;
          abort_wait = 0;
          any_status_of_tag[hold_abort_tag] = 1;
          want_status_of_tag[hold_abort_tag] = ST_ABORT_REQUESTED;
        end
      end
      if (hold_reset_test && cycle_count == HOLD_RESET_CYCLE) begin
        for (int e = 0; e < 64; e++)
        if (hold_reset_func < 0 && dut.u_park.parked_q[e] &&
            int'(dut.u_park.tag_q[e]) != hold_abort_tag)
          hold_reset_func = int'(dut.u_park.func_q[e]);
        if (hold_reset_func < 0) hold_reset_func = 1;
        life_fn_state[hold_reset_func] <= FN_RESET;
        life_fn_gen[hold_reset_func] <= life_fn_gen[hold_reset_func] + 1'b1;
        foreach (cmds[i]) begin
          if (cmds[i].open && cmds[i].func == hold_reset_func) begin
            any_status_of_tag[i]  = 1;
            want_status_of_tag[i] = ST_ABORT_REQUESTED;
          end
        end
      end
      if (hold_reset_test && cycle_count > HOLD_RESET_CYCLE + 1 && hold_reset_idle < 0 &&
          !dma_fn_busy[hold_reset_func])
        hold_reset_idle = cycle_count;
      if (dma_track_done_valid && dma_track_done_ready && hold_f3_open &&
          int'(dma_track_done.tag) >= HOLD_FIRST_F3) begin
        if (cycle_count - hold_f3_start > hold_worst) hold_worst = cycle_count - hold_f3_start;
        hold_f3_done++;
        hold_f3_open = 0;
        hold_f3_next = cycle_count + 50;
      end
    end
  end

  // Read tag table RAM alone: a fill, then phases of random use, a read and write of one word in
  // one cycle, a read of the word written in the previous cycle, and reads and writes of other
  // words in every cycle. Back-to-back reads of changing words pin the read latency to one cycle.
  bit tram_test = 0;
  task automatic run_tag_ram();
    logic [TRAM_WIDTH-1:0] model[TRAM_DEPTH];
    logic [TRAM_WIDTH-1:0] want;
    bit check;
    int check_phase;
    int prev_wr;
    int checks[4];
    int same[4];
    check = 0;
    check_phase = 0;
    prev_wr = 0;
    for (int p = 0; p < 4; p++) begin
      checks[p] = 0;
      same[p]   = 0;
    end
    for (int a = 0; a < TRAM_DEPTH; a++) begin
      @(negedge clk);
      tram_rd_en = 1'b0;
      tram_wr_en = 1'b1;
      tram_wr_addr = TRAM_ADDR_W'(a);
      tram_wr_data = {$urandom(), $urandom()};
      model[a] = tram_wr_data;
    end
    for (int p = 0; p < 4; p++) begin
      for (int cyc = 0; cyc < 2000; cyc++) begin
        @(negedge clk);
        if (check) begin
          checks[check_phase]++;
          if (tram_rd_data !== want)
            fail($sformatf(
                 "tag RAM phase %0d: read %h, expected %h", check_phase, tram_rd_data, want));
        end
        tram_wr_data = {$urandom(), $urandom()};
        case (p)
          0: begin
            tram_rd_en = coin(75);
            tram_wr_en = coin(50);
            tram_wr_addr = TRAM_ADDR_W'(rnd(TRAM_DEPTH));
            tram_rd_addr = coin(25) ? tram_wr_addr :
                coin(33) ? TRAM_ADDR_W'(prev_wr) : TRAM_ADDR_W'(rnd(TRAM_DEPTH));
          end
          1: begin
            tram_rd_en   = 1'b1;
            tram_wr_en   = 1'b1;
            tram_wr_addr = TRAM_ADDR_W'(rnd(TRAM_DEPTH));
            tram_rd_addr = tram_wr_addr;
          end
          2: begin
            tram_rd_en   = 1'b1;
            tram_wr_en   = 1'b1;
            tram_rd_addr = TRAM_ADDR_W'(prev_wr);
            tram_wr_addr = TRAM_ADDR_W'(rnd(TRAM_DEPTH));
          end
          default: begin
            tram_rd_en   = 1'b1;
            tram_wr_en   = 1'b1;
            tram_rd_addr = TRAM_ADDR_W'(cyc % TRAM_DEPTH);
            tram_wr_addr = TRAM_ADDR_W'((cyc + 1 + rnd(TRAM_DEPTH - 1)) % TRAM_DEPTH);
          end
        endcase
        check = tram_rd_en;
        check_phase = p;
        if (tram_rd_en && tram_wr_en && (tram_rd_addr == tram_wr_addr)) begin
          want = tram_wr_data;
          same[p]++;
        end else begin
          want = model[tram_rd_addr];
        end
        if (tram_wr_en) begin
          model[tram_wr_addr] = tram_wr_data;
          prev_wr = int'(tram_wr_addr);
        end
      end
    end
    @(negedge clk);
    if (check) begin
      checks[check_phase]++;
      if (tram_rd_data !== want) fail("tag RAM: last read wrong");
    end
    tram_rd_en = 1'b0;
    tram_wr_en = 1'b0;
    for (int p = 0; p < 4; p++)
      $display(
          "TAG RAM phase %0d: %0d reads checked, %0d of a word written in their cycle",
          p,
          checks[p],
          same[p]
      );
    if (checks[0] < 1000 || checks[1] != 2000 || checks[2] != 2000 || checks[3] != 2000 ||
        same[0] == 0 || same[1] != 2000)
      fail("tag RAM phases ran short");
  endtask

  always @(posedge clk) begin
    rx_prp_cpl_valid <= 1'b0;
    rx_dma_cpl_valid <= 1'b0;
    if (rst_n) begin
      foreach (reads[i]) if (reads[i].wait_cycles > 0) reads[i].wait_cycles--;
      if (rx_read < 0 && !coin(cpl_delay_pct)) begin
        int cand[$];
        cand = {};
        foreach (reads[i]) if (reads[i].wait_cycles == 0) cand.push_back(i);
        if (cand.size() > 0) begin
          longint unsigned a;
          int to_rcb;
          int left;
          rx_read = cand[rnd(cand.size())];
          foreach (cand[k]) if (int'(reads[cand[k]].tag) == cpl_follow_tag) rx_read = cand[k];
          a = reads[rx_read].addr + reads[rx_read].sent;
          to_rcb = 64 - int'(a % 64);
          left = reads[rx_read].bytes - reads[rx_read].sent;
          rx_chunk = (left < to_rcb) ? left : (coin(cpl_rcb_pct) ? to_rcb : left);
          rx_chunk_sent = 0;
        end
      end
      if (rx_read >= 0 && reads[rx_read].ur) begin
        rx_dma_cpl_valid <= 1'b1;
        rx_cpl_beat <= '0;
        rx_cpl_beat.tag <= reads[rx_read].tag;
        rx_cpl_beat.req_id <= reads[rx_read].rid;
        rx_cpl_beat.status <= CPL_UR;
        rx_cpl_beat.byte_count <= 12'(reads[rx_read].bytes);
        rx_cpl_beat.first <= 1'b1;
        rx_cpl_beat.last <= 1'b1;
        if (stop_fail_cycle < 0) stop_fail_cycle = cycle_count;
        reads.delete(rx_read);
        rx_read = -1;
      end
      if (rx_read >= 0) begin
        longint unsigned a;
        int n;
        a = reads[rx_read].addr + reads[rx_read].sent;
        n = rx_chunk - rx_chunk_sent;
        if (n > 64) n = 64;
        if (reads[rx_read].is_prp) rx_prp_cpl_valid <= 1'b1;
        else rx_dma_cpl_valid <= 1'b1;
        rx_cpl_beat.tag <= reads[rx_read].tag;
        rx_cpl_beat.req_id <= reads[rx_read].rid;
        rx_cpl_beat.status <= CPL_SC;
        rx_cpl_beat.byte_count <= 12'(reads[rx_read].bytes - reads[rx_read].sent + rx_chunk_sent);
        rx_cpl_beat.lower_addr <= 7'(a - rx_chunk_sent);
        rx_cpl_beat.len_dw <= 10'(rx_chunk / 4);
        rx_cpl_beat.has_data <= 1'b1;
        rx_cpl_beat.first <= (rx_chunk_sent == 0);
        for (int q = 0; q < 64; q++) rx_cpl_beat.data[8*q+:8] <= (q < n) ? hbyte(a + q) : 8'h00;
        rx_chunk_sent += n;
        reads[rx_read].sent += n;
        rx_cpl_beat.last <= (rx_chunk_sent == rx_chunk);
        if (rx_chunk_sent == rx_chunk) begin
          cpl_follow_tag = -1;
          if (reads[rx_read].sent == reads[rx_read].bytes) reads.delete(rx_read);
          else if (coin(cpl_follow_pct)) begin
            reads[rx_read].wait_cycles = 0;
            cpl_follow_tag = int'(reads[rx_read].tag);
          end else reads[rx_read].wait_cycles = rnd(6);
          rx_read = -1;
        end
      end
    end
  end

  // AXI buffer: reads return in order per ID and interleave across IDs, writes answer per burst
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned addr;
    int beats;
    int sent;
    int wait_cycles;
  } burst_t;
  burst_t ar_q[$];
  burst_t aw_q[$];
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int wait_cycles;
    logic [1:0] resp;
  } bresp_t;
  bresp_t b_q[$];
  int w_beat = 0;
  longint unsigned axi_err_addr = '1;
  bit axi_err_lines[longint unsigned];


  always @(posedge clk) begin
    axi_rvalid <= 1'b0;
    if (rst_n) begin
      if (axi_arvalid && axi_arready) begin
        burst_t br;
        br.id = axi_arid;
        br.addr = axi_araddr;
        br.beats = axi_arlen + 1;
        br.sent = 0;
        br.wait_cycles = 3 + rnd(20);
        if (axi_arsize != 3'd6 || axi_arburst != 2'b01) fail("AR not INCR of 64 bytes");
        if (axi_araddr % 64 != 0) fail("AR address not line aligned");
        if ((axi_araddr % 4096) + br.beats * 64 > 4096) fail("AR crosses 4 KiB");
        ar_q.push_back(br);
      end
      foreach (ar_q[i]) if (ar_q[i].wait_cycles > 0) ar_q[i].wait_cycles--;
      if (ar_q.size() > 0 && coin(ready_pct)) begin
        int pick;
        logic [31:0] seen;
        int cand[$];
        seen = '0;
        cand = {};
        foreach (ar_q[i]) begin
          if (!seen[ar_q[i].id]) begin
            seen[ar_q[i].id] = 1'b1;
            if (ar_q[i].wait_cycles == 0) cand.push_back(i);
          end
        end
        if (cand.size() > 0) begin
          longint unsigned a;
          pick = cand[rnd(cand.size())];
          a = ar_q[pick].addr + 64 * ar_q[pick].sent;
          axi_rvalid <= 1'b1;
          axi_rid <= ar_q[pick].id;
          // A beat read in error carries wrong data, which must never reach the host
          begin
            bit bad;
            bad = (a == axi_err_addr) || axi_err_lines.exists(a);
            for (int q = 0; q < 64; q++)
            axi_rdata[8*q+:8] <= bad ? ~bmem[(a+q)%BUF_BYTES] : bmem[(a+q)%BUF_BYTES];
            axi_rresp <= bad ? 2'b10 : 2'b00;
          end
          ar_q[pick].sent++;
          axi_rlast <= (ar_q[pick].sent == ar_q[pick].beats);
          if (ar_q[pick].sent == ar_q[pick].beats) ar_q.delete(pick);
        end
      end

      if (axi_awvalid && axi_awready) begin
        burst_t bw;
        bw.id = axi_awid;
        bw.addr = axi_awaddr;
        bw.beats = axi_awlen + 1;
        bw.sent = 0;
        if (axi_awsize != 3'd6 || axi_awburst != 2'b01) fail("AW not INCR of 64 bytes");
        if ((axi_awaddr % 4096) + bw.beats * 64 > 4096) fail("AW crosses 4 KiB");
        aw_q.push_back(bw);
      end
    end
  end

  // Write data may lead its address, so beats are held until the address is known
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [63:0] strb;
    bit last;
  } wbeat_t;
  wbeat_t w_q[$];

  always @(posedge clk) begin
    axi_bvalid <= 1'b0;
    if (rst_n) begin
      if (axi_wvalid && axi_wready) begin
        wbeat_t wb;
        wb.data = axi_wdata;
        wb.strb = axi_wstrb;
        wb.last = axi_wlast;
        w_q.push_back(wb);
      end
      while (w_q.size() > 0 && aw_q.size() > 0) begin
        wbeat_t wb;
        longint unsigned a;
        wb = w_q.pop_front();
        a  = aw_q[0].addr + 64 * aw_q[0].sent;
        for (int q = 0; q < 64; q++) if (wb.strb[q]) bmem[(a+q)%BUF_BYTES] = wb.data[8*q+:8];
        aw_q[0].sent++;
        if (wb.last != (aw_q[0].sent == aw_q[0].beats)) fail("WLAST misplaced");
        if (aw_q[0].sent == aw_q[0].beats) begin
          bresp_t bb;
          bb.id = aw_q[0].id;
          bb.wait_cycles = 2 + rnd(10);
          bb.resp = (aw_q[0].addr == axi_err_addr) ? 2'b10 : 2'b00;
          b_q.push_back(bb);
          void'(aw_q.pop_front());
        end
      end
      foreach (b_q[i]) if (b_q[i].wait_cycles > 0) b_q[i].wait_cycles--;
      if (b_q.size() > 0 && b_q[0].wait_cycles == 0) begin
        axi_bvalid <= 1'b1;
        axi_bid <= b_q[0].id;
        axi_bresp <= b_q[0].resp;
        void'(b_q.pop_front());
      end
    end
  end

  // Commands and the tracker side
  typedef struct {
    int tag;
    int func;
    bit to_ctrl;
    longint unsigned prp1;
    longint unsigned prp2;
    int total;
    int buf_base;
    longint unsigned ptrs[$];
    int err_at;
    logic [STATUS_W-1:0] err_status;
    int xfer_lens[$];
    int next_off;
    bit open;
    bit failed;
    int abort_at_xfer;
    int race_hold;
    int race_wait;
    bit late_abort;
    int xfer_index;
    bit wr_cut;
  } cmd_t;

  cmd_t cmds[$];

  // Tracker light flags. A function holds every listed command that has not finished, except
  // one that the bench runs at queue depth 1, which holds only the command it has open.
  function automatic bit runs_qd1(int f);
    return (express_test && f == 1) || (lost_test && f == 1) || (hold_test && f == 3);
  endfunction

  always @(posedge clk) begin
    int held[NUM_FUNC];
    for (int f = 0; f < NUM_FUNC; f++) held[f] = 0;
    foreach (cmds[i]) begin
      if (runs_qd1(cmds[i].func) ? cmds[i].open :
          (cmds[i].open || cmds[i].xfer_lens.size() > 0))
        held[cmds[i].func]++;
    end
    for (int f = 0; f < NUM_FUNC; f++)
      track_dma_fn_light[f] <= (held[f] <= 1) || (serial_light && f == serial_func);
  end

  int xfers_sent = 0;
  int xfers_done = 0;
  int xfers_total = 0;
  int done_for_tag[int];
  xfer_req_t xfer_q[$];
  int buf_next = 0;
  longint unsigned next_page = 64'h2_0000_0000;
  int pending_cmd_of_tag[int];
  int xfer_off_of_tag[int];
  int xfer_len_of_tag[int];
  int xfer_buf_of_tag[int];
  logic [STATUS_W-1:0] want_status_of_tag[int];
  bit any_status_of_tag[int];

  function automatic int unsigned page_bytes(int func);
    return 4096 << regs_fn_cc[func][10:7];
  endfunction

  function automatic longint unsigned new_page(int func);
    longint unsigned p = next_page;
    next_page += page_bytes(func) * 2;
    return p;
  endfunction

  function automatic longint unsigned ref_host(int ci, int o);
    int unsigned pg = page_bytes(cmds[ci].func);
    longint unsigned off1 = cmds[ci].prp1 % pg;
    int k = int'((off1 + o) / pg);
    return cmds[ci].ptrs[k] + ((off1 + o) % pg);
  endfunction

  // Builds the PRP layout and the pointer list the walk must follow
  function automatic void build_cmd(int ci, int off1, int list_off);
    int unsigned pg = page_bytes(cmds[ci].func);
    int n;
    longint unsigned a;
    cmds[ci].prp1 = new_page(cmds[ci].func) + off1;
    n = int'((off1 + cmds[ci].total + pg - 1) / pg);
    cmds[ci].ptrs = {};
    cmds[ci].ptrs.push_back(cmds[ci].prp1 - off1);
    cmds[ci].prp2 = 0;
    if (n == 2) begin
      cmds[ci].prp2 = new_page(cmds[ci].func);
      cmds[ci].ptrs.push_back(cmds[ci].prp2);
    end
    if (n > 2) begin
      a = new_page(cmds[ci].func) + list_off;
      cmds[ci].prp2 = a;
      for (int k = 1; k < n; k++) begin
        longint unsigned p;
        if ((a % pg == pg - 8) && (k < n - 1)) begin
          longint unsigned nxt = new_page(cmds[ci].func);
          hset_qword(a, nxt);
          a = nxt;
        end
        p = new_page(cmds[ci].func);
        hset_qword(a, p);
        cmds[ci].ptrs.push_back(p);
        a += 8;
      end
    end
  endfunction

  task automatic add_cmd(int func, bit to_ctrl, int total, int off1, int list_off, int nxfer);
    cmd_t c;
    int   ci;
    int   left;
    ci = cmds.size();
    c.tag = ci;
    c.func = func;
    c.to_ctrl = to_ctrl;
    c.total = total;
    c.err_at = -1;
    c.err_status = ST_SUCCESS;
    c.next_off = 0;
    c.open = 0;
    c.failed = 0;
    c.abort_at_xfer = -1;
    c.race_hold = -1;
    c.race_wait = 0;
    c.late_abort = 0;
    c.xfer_index = 0;
    c.wr_cut = 0;
    c.buf_base = buf_next;
    buf_next += ((total + 63) / 64) * 64 + 64 * (nxfer + 1 + rnd(3));
    if (buf_next >= BUF_BYTES) $fatal(1, "buffer model too small");
    cmds.push_back(c);
    build_cmd(ci, off1, list_off);
    left = total;
    for (int k = 0; k < nxfer - 1 && left > 4; k++) begin
      int l;
      l = 4 * (1 + rnd(left / 4 - 1));
      if (l >= left) break;
      cmds[ci].xfer_lens.push_back(l);
      left -= l;
    end
    cmds[ci].xfer_lens.push_back(left);
    xfers_total += cmds[ci].xfer_lens.size();
  endtask

  // Tracker: one XFER per tag at a time, the next after XFER_DONE
  assign track_dma_xfer_valid = (xfer_q.size() > 0);
  assign track_dma_xfer = (xfer_q.size() > 0) ? xfer_q[0] : '0;

  int abort_pending_tag = -1;
  int hold_others = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;
  int abort_wait = 0;

  // Abort races: one race command at a time, its XFER held back from the port for a while
  int race_open = -1;
  xfer_req_t race_x;
  int race_release = -1;
  int race_arrive[int];
  int race_abort_seen[int];
  int late_abort_sent = 0;
  // Function busy while one of its XFERs is held
  bit busy_seen[int];
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (busy_seen[t]) begin
        if (dma_fn_busy[cmds[t].func]) busy_seen[t] = 1'b1;
      end
      if (track_dma_xfer_valid && track_dma_xfer_ready) busy_seen[int'(track_dma_xfer.tag)] = 1'b0;
      if (dma_track_done_valid && dma_track_done_ready) begin
        if (busy_seen.exists(int'(dma_track_done.tag)) && !busy_seen[int'(dma_track_done.tag)])
          fail($sformatf("function of tag %0d never busy while its XFER was held",
                         dma_track_done.tag));
        busy_seen.delete(int'(dma_track_done.tag));
      end
    end
  end

  // No list read of a context is offered after its transfer's XFER_DONE was taken, until the
  // context asks for a chunk of its next transfer
  bit prp_tx_held_q = 0;
  int list_reads_checked = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (prp_tx_valid && !prp_tx_held_q) begin
        int c;
        // List tags come from a pool, so the context is read from the PRP engine's TX register
        c = int'(u_prp.tx_ctx_q);
        list_reads_checked++;
        if (c >= 0 && c < NUM_XCTX && ctx_ended[c])
          fail($sformatf("list read of context %0d offered after the XFER_DONE of tag %0d", c,
                         ctx_tag[c]));
      end
      prp_tx_held_q <= prp_tx_valid && !prp_tx_ready;
      for (int c = 0; c < NUM_XCTX; c++)
      if (dma_track_done_valid && dma_track_done_ready && ctx_tag[c] == int'(dma_track_done.tag))
        ctx_ended[c] <= 1'b1;
      if (dma_prp_req_valid && dma_prp_req_ready) begin
        ctx_tag[dma_prp_req.ctx]   <= int'(dma_prp_req.tag);
        ctx_ended[dma_prp_req.ctx] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && track_dma_xfer_valid && track_dma_xfer_ready)
      race_arrive[int'(track_dma_xfer.tag)] = cycle_count;
    if (rst_n && track_dma_abort_valid) race_abort_seen[int'(track_dma_abort_tag)] = cycle_count;
  end

  always @(posedge clk) begin
    track_dma_abort_valid <= 1'b0;
    if (rst_n) begin
      if (track_dma_xfer_valid && track_dma_xfer_ready) void'(xfer_q.pop_front());
      if (race_release >= 0 && cycle_count >= race_release) begin
        xfer_q.push_back(race_x);
        race_release = -1;
      end
      if (abort_pending_tag >= 0) begin
        if (abort_wait > 0) abort_wait--;
        else begin
          track_dma_abort_valid <= 1'b1;
          track_dma_abort_tag   <= TAG_W'(abort_pending_tag);
          abort_pending_tag = -1;
        end
      end
      if (dma_track_done_valid && dma_track_done_ready) begin
        int ci;
        ci = int'(dma_track_done.tag);
        if (ci >= cmds.size() || !cmds[ci].open) begin
          fail($sformatf("XFER_DONE for tag %0d without an XFER", dma_track_done.tag));
        end else begin
          int xo;
          int xl;
          xo = xfer_off_of_tag[ci];
          xl = xfer_len_of_tag[ci];
          cmds[ci].open = 0;
          xfers_done++;
          if (race_open == ci) race_open = -1;
          // The tracker may send an abort one cycle after it took the XFER_DONE; it belongs to the
          // finished XFER and must not touch the next one of the tag
          if (cmds[ci].late_abort && cmds[ci].xfer_index == 1) begin
            track_dma_abort_valid <= 1'b1;
            track_dma_abort_tag   <= TAG_W'(ci);
            late_abort_sent++;
          end
          if (any_status_of_tag[ci]) begin
            if (dma_track_done.status != ST_SUCCESS && dma_track_done.status != want_status_of_tag[ci])
              fail($sformatf(
                   "tag %0d status %h, expected success or %h",
                   ci,
                   dma_track_done.status,
                   want_status_of_tag[ci]
                   ));
            if (dma_track_done.status != ST_SUCCESS) cmds[ci].failed = 1;
          end else if (dma_track_done.status != want_status_of_tag[ci]) begin
            fail($sformatf(
                 "tag %0d xfer at %0d: status %h, expected %h",
                 ci,
                 xo,
                 dma_track_done.status,
                 want_status_of_tag[ci]
                 ));
          end
          if (cmds[ci].wr_cut && dma_track_done.status == ST_SUCCESS)
            fail($sformatf("tag %0d had an MWr cut at TX and reported success", ci));
          if (dma_track_done.status != ST_SUCCESS) begin
            cmds[ci].failed = 1;
            fail_count_fn[cmds[ci].func]++;
            xfers_done += cmds[ci].xfer_lens.size();
            cmds[ci].xfer_lens = {};
          end else if (!share_test) begin
            check_xfer(ci, xo, xl);
          end
        end
      end
      // Next XFER of each idle command
      foreach (cmds[i]) begin
        if (!cmds[i].open && cmds[i].xfer_lens.size() > 0 && coin(
                30
            ) && (i == 0 || cycle_count >= hold_others) && express_release(i) && hold_release(i) &&
                lost_release(i) && serial_release(i) &&
                (cmds[i].race_hold < 0 || (race_open < 0 && race_release < 0 &&
                                           xfer_q.size() == 0 && abort_pending_tag < 0))) begin
          xfer_req_t x;
          int l;
          l = cmds[i].xfer_lens.pop_front();
          x = '0;
          x.tag = TAG_W'(cmds[i].tag);
          x.func = FUNC_W'(cmds[i].func);
          x.gen = life_fn_gen[cmds[i].func];
          x.to_ctrl = cmds[i].to_ctrl;
          x.offset = 32'(cmds[i].next_off);
          x.length = XFER_LEN_W'(l);
          x.total = 32'(cmds[i].total);
          xfer_buf_of_tag[i] = cmds[i].buf_base + (cmds[i].next_off / 64) * 64 +
              64 * cmds[i].xfer_index;
          cmds[i].xfer_index++;
          x.buf_addr = AXI_ADDR_W'(xfer_buf_of_tag[i]);
          x.prp1 = cmds[i].prp1;
          x.prp2 = cmds[i].prp2;
          xfer_off_of_tag[i] = cmds[i].next_off;
          xfer_len_of_tag[i] = l;
          any_status_of_tag[i] = 0;
          want_status_of_tag[i] = ST_SUCCESS;
          if (bme_test && cmds[i].func == 1) begin
            any_status_of_tag[i]  = 1;
            want_status_of_tag[i] = ST_DATA_XFER_ERROR;
          end
          if (flush_test && cmds[i].func == 0) begin
            any_status_of_tag[i]  = 1;
            want_status_of_tag[i] = ST_ABORT_REQUESTED;
          end
          if (hold_reset_test && cmds[i].func == hold_reset_func) begin
            any_status_of_tag[i]  = 1;
            want_status_of_tag[i] = ST_ABORT_REQUESTED;
          end
          if (reset_test && cmds[i].func >= 2) begin
            any_status_of_tag[i]  = 1;
            want_status_of_tag[i] = (cmds[i].func == 2) ? ST_DATA_XFER_ERROR : ST_ABORT_REQUESTED;
          end
          if (cmds[i].err_at >= 0 && cmds[i].err_at < cmds[i].next_off + l) begin
            want_status_of_tag[i] = cmds[i].err_status;
          end
          if (stop_kind != STOP_NONE) begin
            want_status_of_tag[i] = (stop_kind == STOP_ERROR_ABORT) ? ST_DATA_XFER_ERROR :
                ST_ABORT_REQUESTED;
          end
          if (cmds[i].abort_at_xfer == 0) begin
            abort_pending_tag = i;
            abort_wait = 20 + rnd(200);
            any_status_of_tag[i] = 1;
            want_status_of_tag[i] = ST_ABORT_REQUESTED;
          end
          cmds[i].abort_at_xfer--;
          cmds[i].next_off += l;
          cmds[i].open = 1;
          if (express_test && cmds[i].func == 1) express_f1_open = 1;
          if (serial_test && cmds[i].func == serial_func) serial_open = 1;
          if (serial_test) serial_left[cmds[i].func]--;
          if (lost_test && cmds[i].func == 1) lost_f1_open = 1;
          if (hold_test && cmds[i].func == 3) begin
            hold_f3_open  = 1;
            hold_f3_start = cycle_count;
          end
          xfers_sent++;
          if (cmds[i].race_hold >= 0) begin
            // Abort after race_wait cycles, XFER at the port after race_hold cycles
            race_open = i;
            abort_pending_tag = i;
            abort_wait = cmds[i].race_wait;
            any_status_of_tag[i] = 0;
            want_status_of_tag[i] = ST_ABORT_REQUESTED;
            if (cmds[i].race_hold == 0) xfer_q.push_back(x);
            else begin
              race_x = x;
              race_release = cycle_count + cmds[i].race_hold;
            end
          end else xfer_q.push_back(x);
        end
      end
    end
  end

  // Block reset in mid-traffic: everything in flight is lost, then new commands must run, the first
  // XFER being offered in the first cycle after the reset
  bit rst_test = 0;
  task automatic reset_in_traffic();
    int first;
    int release_cycle;
    rst_n <= 1'b0;
    @(posedge clk);
    if (track_dma_xfer_ready || axi_rready || axi_bready) fail("ready high during reset");
    xfer_q = {};
    reads = {};
    xl_q = {};
    ar_q = {};
    aw_q = {};
    b_q = {};
    w_q = {};
    xl_open = 0;
    wr_in_tlp = 0;
    hdr_pend = 0;
    wr_buf = {};
    rx_read = -1;
    abort_pending_tag = -1;
    foreach (cmds[i]) begin
      if (cmds[i].open || cmds[i].xfer_lens.size() > 0) begin
        cmds[i].failed = 1;
        xfers_done += cmds[i].xfer_lens.size() + (cmds[i].open ? 1 : 0);
        cmds[i].xfer_lens = {};
        cmds[i].open = 0;
      end
    end
    first = cmds.size();
    add_random(10, 2);
    repeat (4) @(posedge clk);
    // First XFER of the new set waits at the port when the reset ends
    begin
      xfer_req_t x;
      int l;
      l = cmds[first].xfer_lens.pop_front();
      x = '0;
      x.tag = TAG_W'(cmds[first].tag);
      x.func = FUNC_W'(cmds[first].func);
      x.gen = life_fn_gen[cmds[first].func];
      x.to_ctrl = cmds[first].to_ctrl;
      x.offset = 0;
      x.length = XFER_LEN_W'(l);
      x.total = 32'(cmds[first].total);
      xfer_buf_of_tag[first] = cmds[first].buf_base;
      cmds[first].xfer_index++;
      x.buf_addr = AXI_ADDR_W'(xfer_buf_of_tag[first]);
      x.prp1 = cmds[first].prp1;
      x.prp2 = cmds[first].prp2;
      xfer_off_of_tag[first] = 0;
      xfer_len_of_tag[first] = l;
      any_status_of_tag[first] = 0;
      want_status_of_tag[first] = ST_SUCCESS;
      cmds[first].next_off = l;
      cmds[first].open = 1;
      xfer_q.push_back(x);
    end
    // Readies rise on the first edge after the release, so the waiting XFER is held through the
    // first cycle and taken at the end of the second
    release_cycle = cycle_count;
    rst_n <= 1'b1;
    @(posedge clk);
    #0;
    if (track_dma_xfer_ready || axi_rready || axi_bready)
      fail("ready high in the first cycle after reset");
    @(posedge clk);
    #0;
    if (!track_dma_xfer_ready || !axi_rready || !axi_bready)
      fail("ready low in the second cycle after reset");
    if (!race_arrive.exists(first) || race_arrive[first] != release_cycle + 2)
      fail("XFER waiting at the port not taken at the end of the second cycle after reset");
  endtask

  // Data check of a finished transfer against the reference walk
  task automatic check_xfer(int ci, int xo, int xl);
    int bad = 0;
    for (int o = xo; o < xo + xl; o++) begin
      longint unsigned h;
      logic [7:0] want;
      logic [7:0] got;
      h = ref_host(ci, o);
      if (cmds[ci].to_ctrl) begin
        want = hbyte(h);
        got = bmem[xfer_buf_of_tag[ci]+o-xo];
        bexp[xfer_buf_of_tag[ci]+o-xo] = want;
      end else begin
        want = bmem[xfer_buf_of_tag[ci]+o-xo];
        got = hbyte(h);
        hexp[h] = want;
      end
      if (want !== got) begin
        bad++;
        if (bad < 3)
          fail($sformatf(
               "tag %0d %s byte %0d: got %h, expected %h",
               ci,
               cmds[ci].to_ctrl ? "h2c" : "c2h",
               o,
               got,
               want
               ));
      end
    end
  endtask

  function automatic int unsigned hash_seed(string s);
    int unsigned h = 32'h811c9dc5;
    for (int i = 0; i < s.len(); i++) h = (h ^ s[i]) * 32'h0100_0193;
    return h;
  endfunction

  task automatic add_random(int count, int dir);
    for (int i = 0; i < count; i++) begin
      int f;
      int tot;
      bit to_ctrl;
      f = rnd(NUM_FUNC);
      tot = 4 * (1 + rnd(coin(60) ? 1100 : 9000));
      to_ctrl = (dir == 2) ? coin(50) : dir[0];
      add_cmd(f, to_ctrl, tot, 4 * rnd(page_bytes(f) / 4), 8 * rnd(page_bytes(f) / 8 - 1), 1 + rnd(3
              ));
    end
  endtask

  initial begin
    string seed_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "dma_c2h";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "seed_gentle_rain";
    void'($urandom(hash_seed(seed_name)));
    for (int i = 0; i < BUF_BYTES; i++) begin
      bmem[i] = 8'($urandom());
      bexp[i] = bmem[i];
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      regs_fn_cc[f] = '0;
      fn_rid[f] = 16'h0200 + 16'(f);
      life_fn_gen[f] = 8'(f + 1);
      life_fn_state[f] = FN_RUN;
      fn_bme[f] = 1'b1;
      fn_mps[f] = 3'(f % 3);
      fn_mrrs[f] = 3'((f + 1) % 3);
      fw_fn_cfg[f] = '0;
      fw_fn_cfg[f].weight = 4'(f + 1);
      fw_fn_cfg[f].xctx_limit = 5'd6;
      bytes_reported[f] = 0;
      fail_count_fn[f] = 0;
      bytes_moved[f] = 0;
    end
    regs_fn_cc[3][10:7] = 4'd1;
    fw_glb_cfg = '0;
    fw_glb_cfg.read_timeout = 24'd3000;
    fw_glb_cfg.quarantine_timeout = 24'd9000;

    if (test_name == "dma_c2h" || test_name == "dma_h2c") begin
      bit dir;
      dir = (test_name == "dma_h2c");
      // Every dword offset of PRP1 against a buffer offset
      for (int o = 0; o < 16; o++)
      add_cmd(o % NUM_FUNC, dir, 4 * (1 + rnd(200)) + 256, 4 * o + 64 * rnd(60), 0, 2);
      // Lists, a list pointer with an offset, a chained list
      add_cmd(0, dir, 65536, 'h10c, 'h300, 3);
      add_cmd(1, dir, 32768, 'h4, 'hff0, 2);
      add_cmd(2, dir, 131072, 'hffc, 'hf80, 4);
      add_cmd(3, dir, 49152, 'h1234, 'h1ff0, 3);
      add_random(40, dir);
    end else if (test_name == "dma_rate_c2h_4k") begin
      // Many 4 KiB transfers from every function, everyone ready. The cost of starting each XFER
      // must hide behind the other contexts' TLPs.
      ready_pct = 100;
      cpl_delay_pct = 0;
      rate_check = 1;
      for (int i = 0; i < 96; i++) add_cmd(i % NUM_FUNC, 0, 4096, 0, 'h100, 1);
    end else if (test_name == "dma_rate_c2h" || test_name == "dma_rate_h2c" ||
                 test_name == "dma_rate_c2h_offset") begin
      // Long transfers, everyone ready, to see one beat per cycle
      ready_pct = 100;
      cpl_delay_pct = 0;
      rate_check = 1;
      for (int i = 0; i < 7; i++) begin
        add_cmd(i % NUM_FUNC, test_name == "dma_rate_h2c", 131072,
                (test_name == "dma_rate_c2h_offset") ? 'h104 : 0, 'h100, 1);
      end
    end else if (test_name == "dma_abort_race") begin
      // Abort before, with and after the XFER's arrival. Function 0 has one context, held by a long
      // transfer, so its race XFERs wait in the queue when the abort comes.
      int holds[8] = '{8, 5, 3, 2, 1, 0, 0, 0};
      int waits[8] = '{0, 0, 0, 0, 0, 0, 3, 200};
      fw_fn_cfg[0].xctx_limit = 5'd1;
      add_cmd(0, 0, 131072, 0, 'h40, 1);
      for (int k = 0; k < 16; k++) begin
        add_cmd(k % 2, k / 8, 32768, 4 * rnd(64), 'h80, 1);
        cmds[k+1].race_hold = holds[k%8];
        cmds[k+1].race_wait = waits[k%8];
      end
      // A late abort after the first XFER of a two-XFER command
      add_cmd(1, 0, 16384, 0, 'h40, 2);
      cmds[17].late_abort = 1;
      add_cmd(1, 1, 16384, 0, 'h40, 2);
      cmds[18].late_abort = 1;
    end else if (test_name == "dma_share") begin
      // Weights 1 to 4 with XFERs of 4, 16, 8 and 32 KiB, every function backlogged and free to take
      // contexts: link bytes must split 1:2:3:4, not by XFER count
      int sizes [4] = '{4096, 16384, 8192, 32768};
      int counts[4] = '{70, 50, 70, 50};
      share_test = 1;
      ready_pct = 100;
      cpl_delay_pct = 0;
      for (int f = 0; f < NUM_FUNC; f++) begin
        fw_fn_cfg[f].xctx_limit = 5'd16;
        fn_mps[f] = 3'd1;
        share_win[f] = 0;
      end
      for (int k = 0; k < 70; k++) begin
        for (int f = 0; f < NUM_FUNC; f++) begin
          if (k < counts[f]) begin
            // The buffer is only read, so every command reads the same region
            buf_next = 0;
            add_cmd(f, 0, sizes[f], 0, 'h40, 1);
          end
        end
      end
    end else if (test_name == "dma_express_share" || test_name == "dma_express_light" ||
                 test_name == "dma_serial_split") begin
      // Four functions of weight 1 send 4 KiB controller-to-host XFERs to a link near the Gen5 x4
      // rate. Every XFER of the serial function finds nothing else of its function in the engine,
      // and each function must still move a quarter of the bytes. The split test makes function 0
      // the serial one and holds the three backlogged functions to their share as well. Marked
      // light, as if the tracker held only its open command, the serial function is exempt from
      // the share gate and must take more than its share.
      serial_test = 1;
      serial_light = (test_name == "dma_express_light");
      serial_split = (test_name == "dma_serial_split");
      serial_func = serial_split ? 0 : 3;
      ready_pct = 100;
      tx_wr_pct = 60;
      cpl_delay_pct = 0;
      for (int f = 0; f < NUM_FUNC; f++) begin
        fw_fn_cfg[f].weight = 4'd1;
        fw_fn_cfg[f].xctx_limit = 5'd4;
        fn_mps[f] = 3'd1;
        serial_win[f] = 0;
        serial_left[f] = SERIAL_CMDS * SERIAL_XFERS;
        serial_short[f] = 0;
      end
      // An exempt serial function runs ahead of its share, so it gets twice the commands to stay
      // busy to the end of the window
      if (serial_light) serial_left[serial_func] = 2 * SERIAL_CMDS * SERIAL_XFERS;
      for (int k = 0; k < 2 * SERIAL_CMDS; k++) begin
        for (int f = 0; f < NUM_FUNC; f++) begin
          int ci;
          if (k >= SERIAL_CMDS && !(serial_light && f == serial_func)) continue;
          ci = cmds.size();
          // The buffer is only read, so every command reads the same region
          buf_next = 0;
          add_cmd(f, 0, SERIAL_XFERS * 4096, 0, 'h40, 1);
          cmds[ci].xfer_lens = {};
          for (int x = 0; x < SERIAL_XFERS; x++) cmds[ci].xfer_lens.push_back(4096);
          xfers_total += SERIAL_XFERS - 1;
        end
      end
    end else if (test_name == "dma_xlate_hold" || test_name == "dma_xlate_hold_reset") begin
      // Function 0 writes 16 KiB through a list, so its transfers park between chunks, function 1
      // reads 4 KiB, and function 2 moves 8 KiB from an offset both ways, 8 transfers each
      int sizes[HOLD_MISS_FUNCS] = '{16384, 4096, 8192};
      int offsets[HOLD_MISS_FUNCS] = '{0, 0, 'h200};
      hold_test = 1;
      hold_reset_test = (test_name == "dma_xlate_hold_reset");
      for (int k = 0; k < 8; k++) begin
        for (int f = 0; f < HOLD_MISS_FUNCS; f++) begin
          add_cmd(f, (f == 2) ? k[0] : (f == 1), sizes[f], offsets[f], 'h40, 1);
        end
      end
      for (int k = 0; k < HOLD_COUNT; k++) add_cmd(3, k[0], 4096, 64 * k, 'h40, 1);
    end else if (test_name == "dma_xctx_limit") begin
      xctx_test = 1;
      fw_fn_cfg[0].xctx_limit = 5'd2;
      fw_fn_cfg[1].xctx_limit = 5'd3;
      fw_fn_cfg[2].xctx_limit = 5'd0;
      fw_fn_cfg[3].xctx_limit = 5'd16;
      for (int f = 0; f < NUM_FUNC; f++) xctx_max[f] = 0;
      for (int i = 0; i < 40; i++) add_cmd(i % NUM_FUNC, (i / 4) % 2, 16384, 4 * rnd(64), 'h80, 1);
    end else if (test_name == "dma_bme" || test_name == "dma_tx_cut") begin
      bme_test = 1;
      if (test_name == "dma_tx_cut") begin
        cut_test = 1;
        cpl_delay_pct = 60;
        fw_glb_cfg.read_timeout = 24'hff_ffff;
      end
      for (int i = 0; i < 24; i++) add_cmd(i % 3, (i / 3) % 2, 32768, 4 * rnd(64), 'h80, 2);
    end else if (test_name == "dma_tx_wr_cut") begin
      // Function 1 writes 64-byte transfers of one MWr each, and a TX stall holds the MWr taken
      // just before bus mastering drops until TX must cut it, after its transfer has no other work
      bme_test = 1;
      txwr_stall_test = 1;
      fw_fn_cfg[1].xctx_limit = 5'd2;
      for (int i = 0; i < 100; i++) add_cmd(1, 0, 64, 4 * rnd(1009), 0, 1);
      for (int i = 0; i < 12; i++) add_cmd(2 * (i % 2), 1, 8192, 4 * rnd(64), 'h80, 1);
    end else if (test_name == "dma_axi_rd_err") begin
      // One buffer line of each of these transfers is read in error
      for (int i = 0; i < 8; i++) begin
        add_cmd(i % NUM_FUNC, 0, 16384, 4 * rnd(1024), 'h40, 1);
        axi_err_lines[cmds[i].buf_base+64*(1+rnd(250))] = 1;
        cmds[i].err_at = 0;
        cmds[i].err_status = ST_DATA_XFER_ERROR;
      end
      add_random(8, 0);
    end else if (test_name == "dma_h2c_4k") begin
      // A 4,096-byte read request, whose completions carry Byte Count 0 and may carry Length 0
      fn_mrrs[0] = 3'd5;
      for (int i = 0; i < 6; i++) begin
        buf_next = (buf_next + 4095) & ~4095;
        add_cmd(0, 1, (i < 3) ? 4096 : 4096 * (2 + i), 0, 0, 1);
      end
      add_random(6, 2);
    end else if (test_name == "dma_reset") begin
      reset_test = 1;
      for (int i = 0; i < 12; i++) add_cmd(i % NUM_FUNC, i % 2, 65536, 4 * rnd(64), 'h80, 2);
    end else if (test_name == "dma_reset_flush") begin
      flush_test = 1;
      fw_fn_cfg[0].xctx_limit = 5'd1;
      for (int i = 0; i < 6; i++) add_cmd(0, 0, 16384, 0, 'h40, 1);
      for (int i = 0; i < 24; i++) add_cmd(1 + i % 3, 1, 32768, 4 * rnd(64), 'h80, 1);
    end else if (test_name == "dma_block_reset") begin
      rst_test = 1;
      add_random(20, 2);
    end else if (test_name == "dma_mixed") begin
      ready_pct = 55;
      cpl_delay_pct = 40;
      add_random(60, 2);
    end else if (test_name == "dma_errors") begin
      // Refused translation of a data page
      add_cmd(0, 0, 16384, 'h40, 0, 1);
      refuse_page = cmds[0].ptrs[2] >> 12;
      cmds[0].err_at = 0;
      cmds[0].err_status = ST_DATA_XFER_ERROR;
      // Data entry with an offset
      add_cmd(1, 1, 16384, 'h0, 'h100, 1);
      hset_qword(cmds[1].prp2 + 8, cmds[1].ptrs[2] + 64'h200);
      cmds[1].err_at = 0;
      cmds[1].err_status = ST_INVALID_PRP_OFFSET;
      // AXI error on a buffer read and on a buffer write
      add_cmd(2, 0, 8192, 'h80, 0, 1);
      axi_err_addr = cmds[2].buf_base + 4096;
      cmds[2].err_at = 0;
      cmds[2].err_status = ST_DATA_XFER_ERROR;
      add_cmd(0, 1, 8192, 'h0, 0, 1);
      cmds[3].buf_base = cmds[2].buf_base;
      cmds[3].err_at = 0;
      cmds[3].err_status = ST_DATA_XFER_ERROR;
      // Healthy neighbours
      add_random(12, 2);
    end else if (test_name == "dma_timeout") begin
      delay_first_data_read = 4000;
      hold_others = 400;
      add_cmd(1, 1, 8192, 'h20, 0, 1);
      cmds[0].err_at = 0;
      cmds[0].err_status = ST_DATA_XFER_ERROR;
      add_random(10, 2);
    end else if (test_name == "dma_lost_cpl") begin
      lost_test = 1;
      ready_pct = 100;
      cpl_delay_pct = 0;
      fw_glb_cfg.read_timeout = 24'(LOST_TIMEOUT);
      for (int i = 0; i < LOST_F1; i++) add_cmd(1, i % 2 == 0, 8192, 4 * rnd(1024), 'h40, 1);
      add_cmd(0, 1, 4096, 0, 0, 1);
      cmds[LOST_F1].err_at = 0;
      cmds[LOST_F1].err_status = ST_DATA_XFER_ERROR;
    end else if (test_name == "dma_quarantine") begin
      // The only read of the only command times out and its completion comes long after
      delay_first_data_read = 8000;
      add_cmd(1, 1, 2048, 'h20, 0, 1);
      cmds[0].err_at = 0;
      cmds[0].err_status = ST_DATA_XFER_ERROR;
    end else if (test_name == "dma_tag_ram") begin
      tram_test = 1;
    end else if (test_name == "dma_h2c_b2b") begin
      // Host reads answered at once in 64-byte completions, which often follow their read's
      // previous completion without a gap, with every port ready
      port_test = 1;
      mrd_fast = 1;
      ready_pct = 100;
      cpl_delay_pct = 0;
      cpl_rcb_pct = 100;
      cpl_follow_pct = 60;
      for (int f = 0; f < NUM_FUNC; f++) fw_fn_cfg[f].xctx_limit = 5'd8;
      for (int i = 0; i < 32; i++)
      add_cmd(i % NUM_FUNC, 1, 4 * (1 + rnd(4000)), 4 * rnd(1024), 8 * rnd(500), 1 + rnd(2));
    end else if (test_name == "dma_queue_ram") begin
      // Neighbouring tags share a word of the function and direction table, and every function
      // and both directions are mixed among them
      queue_test = 1;
      ready_pct = 100;
      cpl_delay_pct = 0;
      for (int i = 0; i < 48; i++)
      add_cmd(i % NUM_FUNC, ((i / 2) % 2) == 1, 64 * (1 + rnd(32)), 4 * rnd(16), 'h100, 1 + rnd(3));
    end else if (test_name == "dma_h2c_latency") begin
      // One read transfer alone, every port ready and the host answering at once
      lat_test = 1;
      mrd_fast = 1;
      ready_pct = 100;
      cpl_delay_pct = 0;
      add_cmd(0, 1, 2048, 0, 0, 1);
    end else if (test_name == "dma_reset_xlate" || test_name == "dma_abort_xlate" ||
                 test_name == "dma_abort_cpl_err" || test_name == "dma_error_abort") begin
      // One 36 KiB read of the host with a PRP list, stopped while a failure is on its way, or
      // failed before an abort. The first to arrive decides the status.
      stop_kind = (test_name == "dma_reset_xlate") ? STOP_RESET_XLATE :
          (test_name == "dma_abort_xlate") ? STOP_ABORT_XLATE :
          (test_name == "dma_abort_cpl_err") ? STOP_ABORT_CPL : STOP_ERROR_ABORT;
      add_cmd(0, 1, 36864, 0, 'h40, 1);
      if (stop_kind inside {STOP_ABORT_XLATE, STOP_ERROR_ABORT})
        refuse_page = cmds[0].ptrs[0] >> 12;
    end else if (test_name == "dma_express" || test_name == "dma_express_stall" ||
                 test_name == "dma_express_serial") begin
      // The link is slower than the buffer, so MWr wait in the rings as they do behind PCIe. The
      // stall case also holds back the AXI ports, so offered read bursts wait while the other
      // ring gets new reads.
      express_test = 1;
      express_serial = (test_name == "dma_express_serial");
      ready_pct = (test_name == "dma_express_stall") ? 85 : 100;
      tx_wr_pct = 60;
      cpl_delay_pct = 0;
      for (int f = 0; f < NUM_FUNC; f++) fn_mps[f] = 3'd1;
      fw_fn_cfg[0].xctx_limit = 5'd4;
      for (int i = 0; i < EXPRESS_ALONE + EXPRESS_BESIDE; i++)
        add_cmd(1, 0, 4096, 4 * rnd(1024), 0, 1);
      if (express_serial)
        for (int i = 0; i < EXPRESS_SERIAL_CMDS; i++) add_cmd(0, 0, 4096, 0, 0, 1);
      else for (int i = 0; i < 40; i++) add_cmd(0, 0, 16384, 4 * rnd(16), 'h40, 1);
    end else if (test_name == "dma_abort") begin
      add_cmd(0, 0, 131072, 'h8, 'h40, 2);
      cmds[0].abort_at_xfer = 0;
      add_cmd(1, 1, 131072, 'h8, 'h40, 2);
      cmds[1].abort_at_xfer = 1;
      add_random(10, 2);
    end else begin
      $display("TEST FAILED: %s: unknown test", test_name);
      $fatal(1);
    end

    hinit = hmem;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (tram_test) run_tag_ram();

    for (int cyc = 0; cyc < WATCHDOG; cyc++) begin
      @(posedge clk);
      if (rst_test && cyc == 1500) reset_in_traffic();
      // A quarantined tag must not keep its function busy, or the function's reset waits for it
      if (test_name == "dma_quarantine" && xfers_done == xfers_total && reads.size() != 0) begin
        quar_wait++;
        if (quar_wait == 50) begin
          quar_checked = 1;
          if (dma_fn_busy != '0) fail("function busy while only a quarantined tag is held");
        end
      end
      if (xfers_done == xfers_total && reads.size() == 0 && xl_q.size() == 0 && ar_q.size() == 0 &&
          aw_q.size() == 0 && b_q.size() == 0)
        break;
    end
    repeat (100) @(posedge clk);

    if (xfers_done != xfers_total)
      fail($sformatf("hang: %0d of %0d transfers done", xfers_done, xfers_total));
    if (xl_open != 0) fail($sformatf("%0d translations not released", xl_open));
    if (dma_fn_busy != '0 || prp_fn_busy != '0) fail("function busy after the end");
    // Nothing outside the transfers may change
    foreach (hmem[a]) begin
      if (hmem[a] !== (hexp.exists(a) ? hexp[a] : hbyte_orig(a)) && !touched_by_failed(a)) begin
        fail($sformatf("host byte %h written outside the transfers", a));
        break;
      end
    end
    for (int i = 0; i < BUF_BYTES; i++) begin
      if (bmem[i] !== bexp[i] && !buf_of_failed(i)) begin
        fail($sformatf("buffer byte %h changed outside the transfers", i));
        break;
      end
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (bytes_reported[f] * 64 < bytes_moved[f])
        fail($sformatf(
             "function %0d: %0d units reported for %0d bytes", f, bytes_reported[f], bytes_moved[f]
             ));
    end
    if (test_name == "dma_queue_ram") begin
      $display("queue: %0d pops, %0d right after the write, %0d intakes and %0d pops back to back",
               queue_pops, queue_rd_after_wr, queue_take_b2b, queue_pop_b2b);
      if (queue_pops != xfers_total) fail("queue pops differ from the XFERs sent");
      if (queue_rd_after_wr == 0) fail("no XFER was read in the cycle after its write");
      if (queue_take_b2b == 0) fail("no XFERs were taken in consecutive cycles");
      if (queue_pop_b2b == 0) fail("no pops came at the queue's full rate");
    end
    if (test_name == "dma_errors") begin
      for (int i = 0; i < 4; i++)
      if (!cmds[i].failed) fail($sformatf("error command %0d passed", i));
    end
    if (test_name == "dma_timeout" && !cmds[0].failed) fail("timed-out read did not fail");
    if (test_name == "dma_quarantine") begin
      if (!cmds[0].failed) fail("timed-out read did not fail");
      if (!quar_checked) fail("the transfer did not end while its read was quarantined");
    end
    if (test_name == "dma_abort_race") begin
      for (int i = 1; i <= 16; i++) begin
        if (!race_arrive.exists(i) || !race_abort_seen.exists(i))
          fail($sformatf("race command %0d: no XFER or no abort seen", i));
        else
          $display(
              "race command %0d: abort %0d cycles before the XFER",
              i,
              race_arrive[i] - race_abort_seen[i]
          );
      end
      if (late_abort_sent != 2) fail("late aborts not sent");
      for (int i = 17; i <= 18; i++)
      if (cmds[i].failed) fail($sformatf("late abort hit command %0d", i));
      if (cmds[0].failed) fail("background command failed");
    end
    if (hold_test) begin
      $display("hold: function 3 took at most %0d cycles over %0d transfers (limit %0d)",
               hold_worst, hold_f3_done, HOLD_LIMIT);
      if (hold_f3_done != HOLD_COUNT) fail("function 3 did not finish its transfers");
      if (hold_worst > HOLD_LIMIT)
        fail($sformatf("function 3 waited %0d cycles beside functions whose translations miss",
                       hold_worst));
      if (hold_abort_tag >= 0 && !cmds[hold_abort_tag].failed)
        fail("the aborted parked transfer passed");
      $display("hold: %0d parks, %0d resumes (%0d with chunks left), %0d ended without a context",
               hold_parks, hold_resumes, hold_resume_mid, hold_ends);
      if (hold_parks == 0) fail("no transfer was parked");
      if (!hold_reset_test && hold_resume_mid == 0)
        fail("no parked transfer resumed with chunks left to walk");
      if (hold_ends == 0) fail("no parked transfer ended without a context");
      if (hold_reset_test) begin
        $display("hold: function %0d idle %0d cycles after its reset", hold_reset_func,
                 hold_reset_idle - HOLD_RESET_CYCLE);
        if (hold_reset_idle < 0 || hold_reset_idle > HOLD_RESET_CYCLE + HOLD_RESET_LIMIT)
          fail("the reset function stayed busy");
        if (fail_count_fn[hold_reset_func] == 0)
          fail("no transfer of the reset function was aborted");
      end
    end
    if (test_name == "dma_xctx_limit") begin
      int want_max[NUM_FUNC] = '{2, 3, 1, 10};
      for (int f = 0; f < 3; f++)
      if (xctx_max[f] != want_max[f])
        fail($sformatf(
             "function %0d held at most %0d contexts, limit %0d never reached",
             f,
             xctx_max[f],
             want_max[f]
             ));
    end
    if (txwr_stall_test) begin
      $display("dma: %0d MWr cut at TX", wr_cuts);
      if (wr_cuts == 0) fail("no MWr was waiting at TX to be cut");
    end
    if (test_name == "dma_bme" || test_name == "dma_tx_cut" || test_name == "dma_tx_wr_cut") begin
      $display(
          "BME: %0d TLPs of function 1 started after bus mastering was cleared, the last %0d cycles later",
          bme_late_tlps, bme_last_tlp - BME_OFF_CYCLE);
      if (bme_late_tlps != 0) fail("function 1 started a TLP after bus mastering was cleared");
      if (cut_test) begin
        $display("dma: %0d reads cut at TX", cut_reads);
        if (cut_reads == 0) fail("no read of function 1 was waiting to be cut");
      end
      if (fail_count_fn[1] == 0) fail("no transfer of function 1 ended with an error");
      if (fail_count_fn[0] != 0 || fail_count_fn[2] != 0) fail("a healthy function saw an error");
    end
    if (test_name == "dma_share") begin
      longint total;
      total = 0;
      for (int f = 0; f < NUM_FUNC; f++) total += share_win[f];
      if (share_moved < SHARE_END) fail("share window not reached");
      if (share_backlog_lost) fail("a function ran out of work inside the share window");
      for (int f = 0; f < NUM_FUNC; f++) begin
        real share;
        real want;
        share = real'(share_win[f]) / real'(total);
        want  = real'(f + 1) / 10.0;
        $display("SHARE function %0d weight %0d: %0.3f of the bytes, weighted share %0.3f", f,
                 f + 1, share, want);
        if (share < want * 0.95 || share > want * 1.05)
          fail($sformatf("function %0d byte share %0.3f, weighted share %0.3f", f, share, want));
      end
    end
    if (serial_test) begin
      longint total;
      total = 0;
      for (int f = 0; f < NUM_FUNC; f++) total += serial_win[f];
      if (serial_moved < SERIAL_END) fail("serial share window not reached");
      for (int f = 0; f < NUM_FUNC; f++) begin
        real share;
        share = real'(serial_win[f]) / real'(total);
        $display("SERIAL SHARE function %0d%s: %0.4f of the bytes, weighted share 0.2500", f,
                 (f == serial_func) ? " (one XFER at a time)" : "", share);
        if (serial_short[f]) fail($sformatf("function %0d ran out of work inside the window", f));
        // The backlogged split over this window of 512 transfers still follows the movers' order
        // by a few percent with the serial function last, so dma_express_share leaves it out
        if (!serial_light && (serial_split || f == serial_func) &&
            (share < 0.25 * 0.95 || share > 0.25 * 1.05))
          fail($sformatf("function %0d byte share %0.4f, weighted share 0.2500", f, share));
        if (f == serial_func && serial_light && share <= 0.25 * 1.05)
          fail($sformatf("light function %0d held to byte share %0.4f", f, share));
      end
    end
    if (test_name == "dma_axi_rd_err") begin
      // Each host byte of a failed transfer holds its old value or the right data, never a bad byte
      for (int i = 0; i < 8; i++) begin
        int wrong;
        wrong = 0;
        if (!cmds[i].failed) fail($sformatf("command %0d passed despite its read error", i));
        for (int o = 0; o < cmds[i].total; o++) begin
          longint unsigned h;
          h = ref_host(i, o);
          if (hbyte(h) !== bmem[cmds[i].buf_base+o] && hbyte(h) !== hbyte_orig(h)) wrong++;
        end
        if (wrong != 0) fail($sformatf("command %0d: %0d wrong bytes reached the host", i, wrong));
      end
    end
    if (test_name == "dma_h2c_4k") begin
      if (reads_4k == 0) fail("no 4,096-byte read was issued");
      for (int i = 0; i < 6; i++)
      if (cmds[i].failed) fail($sformatf("4 KiB command %0d failed", i));
    end
    if (port_test) begin
      $display("PORTS: completion copy read in consecutive cycles %0d", port_cpl_rd_b2b);
      $display("PORTS: received count written in consecutive cycles %0d, read as written %0d",
               port_recv_wr_b2b, port_recv_same);
      $display("PORTS: writer copy read in consecutive cycles %0d, takes two cycles apart %0d",
               port_wr_rd_b2b, port_take_b2b);
      $display("PORTS: sweep copy read as written %0d, AXI bursts back to back %0d",
               port_time_same, port_axi_b2b);
      $display("PORTS: closest completion record read after its write %0d cycles",
               port_rec_gap_min);
      if (port_cpl_rd_b2b == 0 || port_recv_wr_b2b == 0 || port_recv_same == 0 ||
          port_wr_rd_b2b == 0 || port_take_b2b == 0 || port_axi_b2b == 0)
        fail("a read tag table port never saw back-to-back use");
      if (port_time_same == 0) fail("the sweep copy was never read in the cycle of a write");
      if (port_rec_gap_min > 4) fail("no completion came soon after its read was issued");
      foreach (cmds[i]) if (cmds[i].failed) fail($sformatf("command %0d failed", i));
    end
    if (lat_test) begin
      $display("LATENCY: offer to MRd %0d cycles (at most %0d)", lat_mrd - lat_offer,
               MRD_LATENCY_MAX);
      $display("LATENCY: last completion beat to AXI address %0d cycles (at most %0d)",
               lat_aw - lat_cpl_done, AW_LATENCY_MAX);
      if (lat_offer < 0 || lat_mrd < 0 || lat_cpl_done < 0 || lat_aw < 0)
        fail("latency events not seen");
      else begin
        if (lat_mrd - lat_offer > MRD_LATENCY_MAX) fail("MRd later than planned");
        if (lat_aw - lat_cpl_done > AW_LATENCY_MAX) fail("AXI burst later than planned");
      end
      if (cmds[0].failed) fail("latency command failed");
    end
    if (stop_kind != STOP_NONE) begin
      $display("STOP %s: stop at cycle %0d, failure at cycle %0d", test_name, stop_cycle,
               stop_fail_cycle);
      if (stop_cycle < 0 || stop_fail_cycle < 0) fail("the stop or the failure never came");
      else if ((stop_kind == STOP_ERROR_ABORT) != (stop_fail_cycle < stop_cycle))
        fail("the stop and the failure came in the wrong order for this test");
      if (!cmds[0].failed) fail("the stopped command passed");
    end
    if (express_test) begin
      $display("EXPRESS: function 1 XFER to XFER_DONE worst %0d cycles alone, %0d beside function 0 (margin %0d), %0d of %0d started beside a busy function 0",
               express_alone_worst, express_beside_worst, EXPRESS_MARGIN, express_loaded,
               EXPRESS_BESIDE);
      if (express_f1_done != EXPRESS_ALONE + EXPRESS_BESIDE)
        fail($sformatf("function 1 finished %0d transfers", express_f1_done));
      if (express_loaded < EXPRESS_BESIDE * 3 / 4)
        fail("function 0 was not busy while function 1 ran beside it");
      if (express_beside_worst > express_alone_worst + EXPRESS_MARGIN)
        fail("function 1 waited behind function 0's MWr");
    end
    if (lost_test) begin
      $display("LOST: read lost at cycle %0d, its transfer failed %0d cycles later", lost_cycle,
               lost_fail_cycle - lost_cycle);
      $display("LOST: function 1 XFER to XFER_DONE worst %0d cycles alone, %0d over %0d transfers during the wait (margin %0d)",
               lost_alone_worst, lost_beside_worst, lost_beside, LOST_MARGIN);
      if (lost_cycle < 0 || lost_fail_cycle < 0)
        fail("no read was lost, or its transfer never ended");
      if (!cmds[LOST_F1].failed) fail("the transfer with the lost completion passed");
      if (lost_f1_done != LOST_F1)
        fail($sformatf("function 1 finished %0d transfers", lost_f1_done));
      if (lost_beside < LOST_MIN_BESIDE)
        fail($sformatf("only %0d transfers of function 1 started during the wait", lost_beside));
      if (lost_beside_worst > lost_alone_worst + LOST_MARGIN)
        fail("function 1 waited behind the lost completion of function 0");
      foreach (cmds[i]) if (i != LOST_F1 && cmds[i].failed) fail($sformatf("command %0d failed", i));
    end
    if (test_name == "dma_abort" && !cmds[0].failed && !cmds[1].failed)
      fail("no transfer was aborted");
    if (rate_check) begin
      // Backlogged window: up to 90% of the data, before the last transfers drain alone
      real util;
      int  n90;
      n90  = (beat_cycle.size() * 9) / 10;
      util = real'(n90) / real'(beat_cycle[n90-1] - beat_cycle[0] + 1);
      $display("RATE %s: %0d beats in %0d cycles (all data: %0d in %0d), %0.3f beats per cycle",
               test_name, n90, beat_cycle[n90-1] - beat_cycle[0] + 1, rate_beats,
               rate_last - rate_first + 1, util);
      if (util < 0.9) fail($sformatf("data rate %0.3f beats per cycle, below 0.9", util));
    end
    if (flush_test) begin
      if (!flush_queued) fail("function 0 had no XFER queued when its reset began");
      if (flush_idle < 0 || flush_idle > FLUSH_CYCLE + FLUSH_LIMIT)
        fail($sformatf("function 0 busy until cycle %0d after its reset at %0d", flush_idle,
                       FLUSH_CYCLE));
      if (!flush_others_busy) fail("the other functions were idle before function 0");
      if (fail_count_fn[0] == 0) fail("no transfer of the reset function was aborted");
    end
    if (reset_test) begin
      if (fail_count_fn[2] == 0) fail("no transfer of the fatal function ended with an error");
      if (fail_count_fn[3] == 0) fail("no transfer of the reset function was aborted");
      if (fail_count_fn[0] != 0 || fail_count_fn[1] != 0) fail("a healthy function saw an error");
    end
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else begin
      $display("TEST FAILED: %s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $finish;
  end

  function automatic logic [7:0] hbyte_orig(longint unsigned a);
    return hinit.exists(a) ? hinit[a] : 8'(a * 7 + 3);
  endfunction

  function automatic bit touched_by_failed(longint unsigned a);
    foreach (cmds[i]) begin
      if (cmds[i].failed && !cmds[i].to_ctrl) begin
        foreach (cmds[i].ptrs[k])
        if (a >= cmds[i].ptrs[k] && a < cmds[i].ptrs[k] + page_bytes(cmds[i].func)) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit buf_of_failed(int i);
    foreach (cmds[c]) begin
      if (cmds[c].failed && cmds[c].to_ctrl && i >= cmds[c].buf_base &&
          i < cmds[c].buf_base + cmds[c].total + 256)
        return 1;
    end
    return 0;
  endfunction

endmodule
