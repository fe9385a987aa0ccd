// PRP engine unit testbench
`timescale 1ns / 1ps
module tb_prp;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_TAG = 256;
  localparam int unsigned WATCHDOG = 200000;
  localparam logic [63:0] XLATE = 64'h0000_0400_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic dma_prp_req_valid;
  logic dma_prp_req_ready;
  prp_req_t dma_prp_req;
  logic prp_dma_seg_valid;
  logic prp_dma_seg_ready;
  prp_seg_t prp_dma_seg;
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
  logic rx_prp_cpl_valid;
  rx_cpl_t rx_cpl_beat;
  logic [NUM_FUNC-1:0] prp_fn_busy;
  logic [NUM_FUNC-1:0][31:0] regs_fn_cc;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  logic [NUM_FUNC-1:0][2:0] fn_mrrs;
  logic [NUM_FUNC-1:0] fn_bme = '1;
  logic tx_rd_drop_valid = 1'b0;
  logic [NUM_XCTX-1:0] dma_prp_ctx_live = '0;
  logic [RD_TAG_W-1:0] tx_rd_drop_tag = '0;
  logic tx_prp_hdr_valid = 1'b0;
  logic [NUM_FUNC-1:0][15:0] fn_rid;
  glb_cfg_t fw_glb_cfg;

  bnv_prp #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) dut (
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

  // Host memory, qword granular
  logic [63:0] host_mem[longint unsigned];
  int unsigned seed_value;
  string test_name;
  int errors = 0;

  function automatic int unsigned rnd(int unsigned n);
    return (n == 0) ? 0 : ($urandom() % n);
  endfunction

  function automatic logic [63:0] mem_rd(longint unsigned addr);
    if (host_mem.exists(addr >> 3)) return host_mem[addr>>3];
    return 64'hdead_beef_dead_beef;
  endfunction

  task automatic fail(string why);
    errors++;
    if (errors < 10) $display("ERROR %0t: %s", $time, why);
  endtask

  // Translation model: fixed offset on the page number, refusal of chosen pages, and pages whose
  // answer is held back so a list read stays pending
  bit refuse_page[longint unsigned];
  int slow_page[longint unsigned];
  int atc_open = 0;
  atc_req_t atc_q[$];
  int atc_delay = 0;
  bit atc_head_slowed = 0;

  always @(posedge clk) begin
    atc_prp_rsp_valid <= 1'b0;
    if (rst_n) begin
      bit head_slow;
      if (prp_atc_req_valid && prp_atc_req_ready) atc_q.push_back(prp_atc_req);
      if (prp_atc_rel_valid) atc_open--;
      head_slow = (atc_q.size() > 0) && slow_page.exists(atc_q[0].page);
      if (head_slow && atc_delay == 0 && !atc_head_slowed) begin
        atc_head_slowed = 1;
        atc_delay = slow_page[longint'(atc_q[0].page)];
      end else if (atc_q.size() > 0 && atc_delay == 0) begin
        atc_req_t r;
        bit ok;
        r = atc_q.pop_front();
        ok = !refuse_page.exists(longint'(r.page));
        atc_head_slowed = 0;
        atc_prp_rsp_valid <= 1'b1;
        atc_prp_rsp.id <= r.id;
        atc_prp_rsp.page <= r.page ^ PAGE_W'(XLATE >> 12);
        atc_prp_rsp.at <= 1'b1;
        atc_prp_rsp.ok <= ok;
        atc_prp_rsp.epoch <= 2'd1;
        if (ok) atc_open++;
        atc_delay = rnd(4);
      end else if (atc_delay > 0) begin
        atc_delay--;
      end
    end
  end
  always @(posedge clk) prp_atc_req_ready <= rst_n && ($urandom() % 4 != 0);

  // Host completer: splits at 64-byte boundaries, reads of different tags interleave by completion
  typedef struct {
    logic [7:0] tag;
    longint unsigned addr;
    int bytes;
    int sent;
    int wait_cycles;
    logic [15:0] rid;
    int bad_kind;
    int ctx;
    int cmd;
    bit late;
    bit lost;
    bit hosted;
    int job;
    longint taken;
  } read_t;
  read_t reads[$];
  bit delay_first = 0;
  int delay_first_cycles = 3000;
  int quar_wait = 0;
  bit quar_checked = 0;
  bit len0_first = 0;
  bit len0_active = 0;
  int len0_reads = 0;
  int rx_beats_left = 0;

  // A list read answered by one two-beat completion whose first beat fails a check: 1 for a byte
  // count 4 above the payload, 2 for 4 below, 3 for a wrong requester ID
  int bad_cpl_at[longint unsigned];
  int bad_cpl_sent = 0;
  int rx_bad_kind = 0;

  // The first list read of function 0 is answered only after lost_cycles, long after its timeout
  bit lost_first = 0;
  int lost_cycles = 0;
  int lost_tag = -1;
  bit lost_answered = 0;
  int rx_read = -1;
  int rx_chunk_bytes = 0;
  int rx_chunk_sent = 0;
  int reads_seen = 0;

  // Bus mastering of one function is cleared in mid-traffic. No list read of it may be offered to
  // TX afterwards, and its transfers may end with Data Transfer Error at any point.
  int bme_cut_cycle = 0;
  int bme_cut_func = -1;
  int bme_errors = 0;
  int stale_func = -1;
  int stale_errors = 0;
  int bme_cut_reads = 0;
  int cycle_count = 0;
  bit tx_held_q = 0;

  // Walks stopped with a list read open. The read is lost (orphan_mode 1) or answered only after
  // late_cycles (orphan_mode 2), and so is any read of function 0 sent in the next few cycles. A
  // lost tag may not come back before its read timeout and quarantine have passed.
  int orphan_mode = 0;
  int late_cycles = 1000;
  int late_until = -1;
  int lost_at[int];
  int late_in_walk = 0;
  int orphan_stops = 0;
  int stop_offsets[int];
  int first_read_bound = 100;

  // Transmit unit model. A read taken from the PRP port waits in the hold and output registers
  // (two reads at most) for the port, then leaves and is reported, or is cut there when its
  // function has lost bus mastering and is reported a cycle later. Long port stalls let several
  // contexts' list reads wait behind the header register.
  bit tx_stall = 0;
  int tx_stall_period = 64;
  int tx_stall_open = 8;
  bit tx_port_hold = 0;
  // The orphan tests time their stops against the read's issue, so there a read reaches the
  // host as it is taken and is reported in the next cycle
  bit tx_direct = 0;
  read_t tx_pipe[$];
  bit tx_cut_report = 0;
  int tx_longest_wait = 0;

  function automatic bit tx_port_ready();
    if (tx_port_hold) return 0;
    if (tx_stall) return (cycle_count % tx_stall_period) >= (tx_stall_period - tx_stall_open);
    if (tx_direct) return 1;
    return $urandom() % 3 != 0;
  endfunction

  // A read reaches the host, or is lost there in the orphan tests
  task automatic host_take(read_t r);
    if (r.late && orphan_mode == 1) lost_at[int'(r.tag)] = cycle_count;
    else reads.push_back(r);
  endtask

  // No list read leaves the block after its transfer has ended, which is the earliest the DMA
  // engine could send the transfer's XFER_DONE
  task automatic tx_leave(read_t r);
    int wait_cycles;
    wait_cycles = int'(($time - r.taken) / 2);
    if (wait_cycles > tx_longest_wait) tx_longest_wait = wait_cycles;
    if (r.job >= 0 && jobs[r.job].done && job_end[r.job] < cycle_count) begin
      fail($sformatf(
           "list read of command %0d (function %0d) at %h left TX at cycle %0d after its transfer ended at cycle %0d",
           r.cmd, read_func(r), r.addr, cycle_count, job_end[r.job]));
    end
  endtask

  function automatic int read_func(read_t r);
    return (r.cmd >= 0) ? cmds[r.cmd].func : -1;
  endfunction

  function automatic bit tx_can_leave(read_t r);
    return ($time - r.taken) >= (tx_direct ? 2 : 4);
  endfunction

  always @(posedge clk) begin
    tx_prp_hdr_valid <= 1'b0;
    tx_rd_drop_valid <= 1'b0;
    if (rst_n) begin
      if (tx_cut_report) begin
        // The cut read's bubble holds the output register for this cycle
        tx_cut_report = 0;
        tx_prp_hdr_valid <= 1'b1;
      end else if (tx_pipe.size() > 0 && tx_can_leave(tx_pipe[0]) && tx_port_ready()) begin
        read_t r;
        r = tx_pipe.pop_front();
        if (fn_bme[cmds[r.cmd].func]) begin
          tx_prp_hdr_valid <= 1'b1;
          tx_leave(r);
          if (!r.hosted && r.lost) lost_at[int'(r.tag)] = cycle_count;
          else if (!r.hosted) host_take(r);
          // The next read enters the output register as this one leaves, and may be cut there
          if (tx_pipe.size() > 0 && tx_can_leave(tx_pipe[0]) && !fn_bme[cmds[tx_pipe[0].cmd].func])
          begin
            r = tx_pipe.pop_front();
            tx_rd_drop_valid <= 1'b1;
            tx_rd_drop_tag <= r.tag;
            bme_cut_reads++;
            tx_cut_report = 1;
          end
        end else begin
          tx_rd_drop_valid <= 1'b1;
          tx_rd_drop_tag <= r.tag;
          bme_cut_reads++;
          tx_cut_report = 1;
        end
      end
    end
    begin
      bit coin;
      coin = tx_stall || ($urandom() % 3 != 0);
      prp_tx_ready <= rst_n && (tx_pipe.size() < 2) && coin;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle_count++;
      if (prp_tx_valid && !tx_held_q && bme_cut_func >= 0 && cycle_count > bme_cut_cycle &&
          prp_tx_hdr.func == FUNC_W'(bme_cut_func))
        fail($sformatf(
             "list read of function %0d offered after bus mastering went off", bme_cut_func));
      tx_held_q <= prp_tx_valid && !prp_tx_ready;
    end
  end

  task automatic prp_take();
    begin
      read_t r;
      if (prp_tx_hdr.kind != TX_MRD || !prp_tx_last) fail("list read is not a one-beat MRd");
      if (!prp_tx_hdr.at) fail("list read without translated address");
      if (prp_tx_hdr.tag < 64 || prp_tx_hdr.tag > 95) fail("list read tag out of range");
      if ((prp_tx_hdr.len_dw * 4) > (128 << fn_mrrs[prp_tx_hdr.func])) fail("list read above MRRS");
      if ((prp_tx_hdr.addr[11:0] + prp_tx_hdr.len_dw * 4) > 4096) fail("list read crosses 4 KiB");
      r.tag = prp_tx_hdr.tag;
      r.addr = prp_tx_hdr.addr ^ XLATE;
      r.bytes = prp_tx_hdr.len_dw * 4;
      r.sent = 0;
      r.wait_cycles = 5 + rnd(60);
      // The first list read of function 0 in the timeout test answers after the read timeout
      if (delay_first && prp_tx_hdr.func == '0) begin
        r.wait_cycles = delay_first_cycles;
        delay_first   = 0;
      end
      r.rid = fn_rid[prp_tx_hdr.func];
      r.bad_kind = 0;
      r.ctx = int'(dut.tx_ctx_q);
      r.cmd = list_cmd(r.addr, r.bytes, int'(prp_tx_hdr.func));
      r.late = 0;
      r.lost = 0;
      r.job = ctx_job[r.ctx];
      r.taken = $time;
      if (orphan_mode != 0) begin
        foreach (reads[i])
        if (reads[i].tag == prp_tx_hdr.tag)
          fail($sformatf("tag %0d reused while its read is open", prp_tx_hdr.tag));
        foreach (tx_pipe[i])
        if (tx_pipe[i].tag == prp_tx_hdr.tag)
          fail($sformatf("tag %0d reused while its read waits at TX", prp_tx_hdr.tag));
        if (lost_at.exists(
                int'(prp_tx_hdr.tag)
            ) && cycle_count < lost_at[int'(prp_tx_hdr.tag)] + int'(fw_glb_cfg.read_timeout) +
                int'(fw_glb_cfg.quarantine_timeout))
          fail($sformatf("lost tag %0d reused", prp_tx_hdr.tag));
        if (prp_tx_hdr.func == '0 && cycle_count < late_until) begin
          r.late = 1;
          r.wait_cycles = late_cycles;
        end
      end
      if (bad_cpl_at.exists(r.addr)) begin
        r.bad_kind = bad_cpl_at[r.addr];
        bad_cpl_at.delete(r.addr);
      end
      // The lost read keeps its tag quarantined, so no other read may carry it until it is answered
      if (lost_tag >= 0 && !lost_answered && int'(prp_tx_hdr.tag) == lost_tag)
        fail($sformatf("quarantined tag %0d reused", lost_tag));
      if (lost_first && prp_tx_hdr.func == '0) begin
        lost_first = 0;
        lost_tag = int'(prp_tx_hdr.tag);
        r.wait_cycles = lost_cycles;
      end
      reads_seen++;
      r.hosted = tx_direct;
      if (tx_direct) host_take(r);
      if (r.cmd < 0) fail("list read of no command");
      else tx_pipe.push_back(r);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && prp_tx_valid && prp_tx_ready) prp_take();
  end

  // The command whose list holds a read, as list pages are never shared
  function automatic int list_cmd(longint unsigned addr, int bytes, int func);
    foreach (cmds[ci]) if (cmds[ci].func == func && in_lists(ci, addr, bytes)) return ci;
    return -1;
  endfunction

  // Every list read lies in a list page of a command that had not ended when the read was first
  // offered. In every cycle it is offered, a context must hold a transfer of that command that the
  // DMA side still runs, or whose chunk is still open, and the command must not have failed.
  int snap_cmd[NUM_XCTX];
  bit snap_ok[NUM_XCTX];
  int late_reads = 0;

  always @(negedge clk) begin
    for (int k = 0; k < NUM_XCTX; k++) begin
      snap_cmd[k] = (ctx_job[k] >= 0) ? jobs[ctx_job[k]].cmd : -1;
      snap_ok[k]  = (ctx_job[k] >= 0) && ((!ctx_stop[k]) || jobs[ctx_job[k]].waiting);
    end
  end

  always @(posedge clk) begin
    if (rst_n && prp_tx_valid) begin
      longint unsigned a;
      int bytes;
      int ci;
      bit held;
      a = prp_tx_hdr.addr ^ XLATE;
      bytes = int'(prp_tx_hdr.len_dw) * 4;
      ci = list_cmd(a, bytes, int'(prp_tx_hdr.func));
      if (ci < 0) begin
        fail($sformatf("list read at %h in no list of its function", a));
      end else begin
        if (!tx_held_q && cmd_end[ci] >= 0 && cmd_end[ci] < $time)
          fail($sformatf("list read of command %0d at %h after it ended", ci, a));
        if (cmd_err_open.exists(ci))
          fail($sformatf("list read of command %0d after its error", ci));
        if (cmd_first_read[ci] < 0) cmd_first_read[ci] = cycle_count;
        held = 0;
        foreach (snap_cmd[k]) if (snap_cmd[k] == ci && snap_ok[k]) held = 1;
        if (!held) begin
          late_reads++;
          fail($sformatf("list read of command %0d at %h offered after its transfer ended", ci, a));
        end
      end
    end
  end

  always @(posedge clk) begin
    rx_prp_cpl_valid <= 1'b0;
    if (rst_n) begin
      foreach (reads[i]) if (reads[i].wait_cycles > 0) reads[i].wait_cycles--;
      if (rx_read < 0) begin
        int cand[$];
        cand = {};
        foreach (reads[i]) if (reads[i].wait_cycles == 0) cand.push_back(i);
        if (cand.size() > 0) begin
          rx_read = cand[rnd(cand.size())];
          begin
            longint unsigned a;
            int to_rcb;
            int left;
            a = reads[rx_read].addr + reads[rx_read].sent;
            to_rcb = 64 - int'(a % 64);
            left = reads[rx_read].bytes - reads[rx_read].sent;
            rx_chunk_bytes = (left < to_rcb) ? left : ((rnd(2) == 0) ? to_rcb : left);
            rx_chunk_sent = 0;
            rx_bad_kind = 0;
            if (reads[rx_read].bad_kind != 0 && reads[rx_read].sent == 0) begin
              rx_chunk_bytes = left;
              rx_bad_kind = reads[rx_read].bad_kind;
              bad_cpl_sent++;
              if (left != 128 || (a % 64) != 0)
                fail("bad completion is not one of two whole beats");
            end
            if (int'(reads[rx_read].tag) == lost_tag) lost_answered = 1;
            if (reads[rx_read].late && reads[rx_read].sent == 0 && ctx_job[reads[rx_read].ctx] >= 0 &&
                jobs[ctx_job[reads[rx_read].ctx]].cmd != reads[rx_read].cmd)
              late_in_walk++;
            // A completion of a 512-byte list read whose Length field is 0 (1,024 dwords), with one
            // extra beat, so a decoder that reads the field as zero sees a complete block
            len0_active = 0;
            if (len0_first && reads[rx_read].sent == 0 && reads[rx_read].bytes == 512) begin
              len0_first  = 0;
              len0_active = 1;
              len0_reads++;
              rx_chunk_bytes = 576;
              reads[rx_read].bytes = 576;
            end
          end
        end
      end
      if (rx_read >= 0) begin
        longint unsigned a;
        a = reads[rx_read].addr + reads[rx_read].sent;
        rx_prp_cpl_valid <= 1'b1;
        rx_cpl_beat.tag <= reads[rx_read].tag;
        rx_cpl_beat.req_id <= reads[rx_read].rid ^ ((rx_bad_kind == 3) ? 16'h0004 : 16'h0000);
        rx_cpl_beat.status <= CPL_SC;
        rx_cpl_beat.byte_count <= len0_active ? 12'd512 :
            12'(reads[rx_read].bytes - reads[rx_read].sent + rx_chunk_sent +
                ((rx_bad_kind == 1) ? 4 : 0) - ((rx_bad_kind == 2) ? 4 : 0));
        rx_cpl_beat.lower_addr <= 7'(a - rx_chunk_sent);
        rx_cpl_beat.len_dw <= len0_active ? 10'd0 : 10'(rx_chunk_bytes / 4);
        rx_cpl_beat.has_data <= 1'b1;
        rx_cpl_beat.first <= (rx_chunk_sent == 0);
        for (int q = 0; q < 8; q++) begin
          rx_cpl_beat.data[64*q+:64] <= mem_rd(a + 8 * q);
        end
        begin
          int n;
          n = rx_chunk_bytes - rx_chunk_sent;
          if (n > 64) n = 64;
          rx_chunk_sent += n;
          reads[rx_read].sent += n;
          rx_cpl_beat.last <= (rx_chunk_sent == rx_chunk_bytes);
          if (rx_chunk_sent == rx_chunk_bytes) begin
            if (reads[rx_read].sent == reads[rx_read].bytes) reads.delete(rx_read);
            else reads[rx_read].wait_cycles = rnd(8);
            rx_read = -1;
          end
        end
      end
    end
  end

  // Reference walk written from the PRP rules
  typedef struct {
    int tag;
    int func;
    longint unsigned prp1;
    longint unsigned prp2;
    int total;
    int expect_err_at;
    logic [STATUS_W-1:0] expect_status;
    longint unsigned ptrs[$];
    longint unsigned list_start[$];
    longint unsigned list_end[$];
  } cmd_t;

  function automatic int unsigned page_bytes(int func);
    return 4096 << regs_fn_cc[func][10:7];
  endfunction

  // Expected data pointers, or the byte offset of the first violation
  function automatic void ref_walk(int ci);
    int unsigned pg = page_bytes(cmds[ci].func);
    longint unsigned off1 = cmds[ci].prp1 % pg;
    int n = int'((off1 + cmds[ci].total + pg - 1) / pg);
    ref_lists(ci);
    cmds[ci].ptrs = {};
    cmds[ci].expect_err_at = -1;
    if (cmds[ci].prp1 % 4 != 0) begin
      cmds[ci].expect_err_at = 0;
      cmds[ci].expect_status = ST_INVALID_PRP_OFFSET;
      return;
    end
    cmds[ci].ptrs.push_back(cmds[ci].prp1 - off1);
    if (n == 2) begin
      if (cmds[ci].prp2 % pg != 0) begin
        cmds[ci].expect_err_at = int'(pg - off1);
        cmds[ci].expect_status = ST_INVALID_PRP_OFFSET;
        return;
      end
      cmds[ci].ptrs.push_back(cmds[ci].prp2);
    end else if (n > 2) begin
      longint unsigned a = cmds[ci].prp2;
      if (a % 8 != 0) begin
        cmds[ci].expect_err_at = int'(pg - off1);
        cmds[ci].expect_status = ST_INVALID_PRP_OFFSET;
        return;
      end
      for (int k = 1; k < n; k++) begin
        longint unsigned e;
        if ((a % pg == pg - 8) && (k < n - 1)) begin
          a = mem_rd(a);
          // The pointer to the next list page is a list entry, so it must be page aligned
          if (a % pg != 0) begin
            cmds[ci].expect_err_at = int'(pg * k - off1);
            cmds[ci].expect_status = ST_INVALID_PRP_OFFSET;
            return;
          end
        end
        e = mem_rd(a);
        if (e % pg != 0) begin
          cmds[ci].expect_err_at = int'(pg * k - off1);
          cmds[ci].expect_status = ST_INVALID_PRP_OFFSET;
          return;
        end
        cmds[ci].ptrs.push_back(e);
        a += 8;
      end
    end
  endfunction

  function automatic longint unsigned ref_host(int ci, int o);
    int unsigned pg = page_bytes(cmds[ci].func);
    longint unsigned off1 = cmds[ci].prp1 % pg;
    int k = int'((off1 + o) / pg);
    return cmds[ci].ptrs[k] + ((off1 + o) % pg);
  endfunction

  // List pages the walk may read, from PRP2 through every chain the walker accepts. PRP1 plays no
  // part beyond the entry count, so a bad PRP1 still leaves the list readable while the command runs.
  function automatic void ref_lists(int ci);
    int unsigned pg = page_bytes(cmds[ci].func);
    longint unsigned off1 = cmds[ci].prp1 % pg;
    int n = int'((off1 + cmds[ci].total + pg - 1) / pg);
    longint unsigned a = cmds[ci].prp2;
    int left = n - 1;
    cmds[ci].list_start = {};
    cmds[ci].list_end   = {};
    if (n <= 2 || a % 8 != 0) return;
    forever begin
      longint unsigned page_end = a - (a % pg) + pg;
      int room = int'((page_end - a) / 8);
      cmds[ci].list_start.push_back(a);
      cmds[ci].list_end.push_back(page_end);
      if (left <= room) return;
      left -= room - 1;
      a = mem_rd(page_end - 8);
      if (a % pg != 0) return;
    end
  endfunction

  function automatic bit in_lists(int ci, longint unsigned addr, int bytes);
    foreach (cmds[ci].list_start[k])
    if (addr >= cmds[ci].list_start[k] && addr + bytes <= cmds[ci].list_end[k]) return 1;
    return 0;
  endfunction

  // Allocator of fresh host pages for lists and data
  longint unsigned next_page = 64'h1_0000_0000;
  function automatic longint unsigned new_page(int func);
    longint unsigned p = next_page;
    next_page += page_bytes(func) * 2;
    return p;
  endfunction

  // Builds a command; list_off places PRP2 inside its list page, chain_off the later list pages
  function automatic void build_cmd(int ci, int func, int total, int off1, int list_off,
                                    int chain_off);
    int unsigned pg = page_bytes(func);
    int n;
    // A list page holding only its chain pointer would chain forever
    if (chain_off >= int'(pg) - 8) chain_off = int'(pg) - 16;
    cmds[ci].func = func;
    cmds[ci].total = total;
    cmds[ci].prp1 = new_page(func) + off1;
    n = int'((off1 + total + pg - 1) / pg);
    cmds[ci].prp2 = 0;
    if (n == 2) cmds[ci].prp2 = new_page(func);
    if (n > 2) begin
      longint unsigned a = new_page(func) + list_off;
      cmds[ci].prp2 = a;
      for (int k = 1; k < n; k++) begin
        while ((a % pg == pg - 8) && (k < n - 1)) begin
          longint unsigned nxt = new_page(func) + chain_off;
          host_mem[a>>3] = nxt;
          a = nxt;
        end
        host_mem[a>>3] = new_page(func);
        a += 8;
      end
    end
  endfunction

  // Request driver: one context per transfer, chunks of up to 4 KiB, next chunk after the last segment
  typedef struct {
    int cmd;
    int ctx;
    int xfer_off;
    int xfer_len;
    int sent;
    int pos;
    bit waiting;
    bit done;
    bit err;
    bit retired;
  } job_t;

  cmd_t cmds[$];
  job_t jobs[$];
  int job_end[int];
  int ctx_job[NUM_XCTX];

  // DMA side view of each context: live while it holds a transfer that has not been stopped. A
  // context freed by a stop rests two cycles, as the DMA engine cannot reuse it at once.
  bit ctx_stop[NUM_XCTX];
  int ctx_rest[NUM_XCTX];
  int stop_pending = 0;
  int stop_active = 0;
  int stop_kept = 0;
  int stop_kept_pending = 0;
  bit stop_cmds[int];

  always @(negedge clk) begin
    for (int k = 0; k < NUM_XCTX; k++)
    dma_prp_ctx_live[k] <= rst_n && (ctx_job[k] >= 0) && !ctx_stop[k];
  end

  // A stopped transfer ends once its open chunk is closed. From the next cycle no list read of the
  // command may be offered.
  task automatic stop_end(int j);
    int c;
    c = jobs[j].ctx;
    if (!jobs[j].done) xfers_done++;
    jobs[j].err = 1;
    jobs[j].waiting = 0;
    jobs[j].done = 1;
    job_end[j] = cycle_count;
    ctx_stop[c] = 0;
    ctx_rest[c] = 2;
    ctx_job[c] = -1;
    cmd_end[jobs[j].cmd] = $time + 2;
    // The next command waits out the rest, so it takes the stopped context
    if (orphan_mode != 0 && jobs[j].cmd + 1 < cmds.size())
      cmd_ready_at[jobs[j].cmd+1] = cycle_count + 3;
  endtask
  int cmd_err_seen[$];
  int xfers_done = 0;
  int xfers_total = 0;
  prp_req_t req_q[$];
  int stall_seg = 0;

  assign dma_prp_req_valid = (req_q.size() > 0);
  assign dma_prp_req = (req_q.size() > 0) ? req_q[0] : '0;
  assign prp_dma_seg_ready = rst_n && (stall_seg == 0);

  always @(posedge clk) begin
    if (rst_n && dma_prp_req_valid && dma_prp_req_ready) void'(req_q.pop_front());
    stall_seg <= (rnd(5) == 0) ? 1 : 0;
  end

  task automatic send_chunk(int j);
    prp_req_t r;
    cmd_t c = cmds[jobs[j].cmd];
    int left = jobs[j].xfer_off + jobs[j].xfer_len - jobs[j].pos;
    int len = (left > 4096) ? 4096 : left;
    if (rnd(3) == 0 && len > 8) len = 4 * (1 + rnd(len / 4 - 1));
    r = '0;
    r.ctx = XCTX_W'(jobs[j].ctx);
    r.tag = TAG_W'(c.tag);
    r.func = FUNC_W'(c.func);
    r.gen = life_fn_gen[c.func];
    r.offset = 32'(jobs[j].pos);
    r.length = XFER_LEN_W'(len);
    r.total = 32'(c.total);
    r.prp1 = c.prp1;
    r.prp2 = c.prp2;
    jobs[j].sent = jobs[j].pos + len;
    jobs[j].waiting = 1;
    req_q.push_back(r);
  endtask

  // Walk ends. From the cycle a transfer's error segment is first offered, no list read of its
  // context may wait at TX or be offered until the context takes its next request.
  bit seg_held_q = 0;
  bit cmd_err_open[int];
  longint cmd_end[$];
  int ctx_cmds[NUM_XCTX][$];

  task automatic seg_offered();
    int j;
    int c;
    c = int'(prp_dma_seg.ctx);
    j = ctx_job[c];
    if (j < 0) return;
    if (prp_dma_seg.err) begin
      if (prp_tx_valid && in_lists(
              jobs[j].cmd, prp_tx_hdr.addr ^ XLATE, int'(prp_tx_hdr.len_dw) * 4
          ))
        fail($sformatf(
             "list read of context %0d waits as its walk ends with %h", c, prp_dma_seg.status));
      cmd_err_open[jobs[j].cmd] = 1;
      cmd_end[jobs[j].cmd] = $time;
    end else if (prp_dma_seg.last && jobs[j].sent == jobs[j].xfer_off + jobs[j].xfer_len &&
                 cmd_xfer_lens[jobs[j].cmd].size() == 0) begin
      cmd_end[jobs[j].cmd] = $time;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && prp_dma_seg_valid && !seg_held_q) seg_offered();
    seg_held_q <= prp_dma_seg_valid && !prp_dma_seg_ready;
    if (rst_n && prp_dma_seg_valid && prp_dma_seg_ready) begin
      int j;
      j = ctx_job[prp_dma_seg.ctx];
      if (j < 0 || !jobs[j].waiting) begin
        fail($sformatf("segment for idle context %0d", prp_dma_seg.ctx));
      end else begin
        cmd_t c;
        c = cmds[jobs[j].cmd];
        if (prp_dma_seg.err && ((c.func == bme_cut_func &&
                                 prp_dma_seg.status == ST_DATA_XFER_ERROR) ||
                                (c.func == stale_func && prp_dma_seg.status == ST_ABORT_REQUESTED)))
        begin
          if (!prp_dma_seg.last) fail("error segment without last");
          if (c.func == stale_func) stale_errors++;
          else bme_errors++;
          jobs[j].err = 1;
          jobs[j].waiting = 0;
          jobs[j].done = 1;
          job_end[j] = cycle_count;
          ctx_job[jobs[j].ctx] = -1;
          xfers_done++;
        end else if (prp_dma_seg.err) begin
          if (c.expect_err_at < 0 || c.expect_err_at > jobs[j].pos)
            fail($sformatf(
                 "cmd %0d: unexpected error %h at %0d", jobs[j].cmd, prp_dma_seg.status, jobs[j].pos
                 ));
          else if (prp_dma_seg.status != c.expect_status)
            fail($sformatf(
                 "cmd %0d: status %h, expected %h", jobs[j].cmd, prp_dma_seg.status, c.expect_status
                 ));
          if (!prp_dma_seg.last) fail("error segment without last");
          jobs[j].err = 1;
          jobs[j].waiting = 0;
          jobs[j].done = 1;
          job_end[j] = cycle_count;
          ctx_job[jobs[j].ctx] = -1;
          xfers_done++;
        end else begin
          longint unsigned exp;
          if (c.expect_err_at >= 0 && jobs[j].pos + prp_dma_seg.len > c.expect_err_at)
            fail($sformatf("cmd %0d: data past the bad entry at %0d", jobs[j].cmd, c.expect_err_at
                 ));
          else begin
            exp = ref_host(jobs[j].cmd, jobs[j].pos);
            if (prp_dma_seg.addr != exp)
              fail($sformatf(
                   "cmd %0d off %0d: addr %h, expected %h",
                   jobs[j].cmd,
                   jobs[j].pos,
                   prp_dma_seg.addr,
                   exp
                   ));
          end
          if (prp_dma_seg.len == 0) fail("empty segment");
          if ((prp_dma_seg.addr % 4096) + prp_dma_seg.len > 4096) fail("segment crosses 4 KiB");
          jobs[j].pos += prp_dma_seg.len;
          if (jobs[j].pos > jobs[j].sent) fail("segment past the request end");
          if (prp_dma_seg.last != (jobs[j].pos == jobs[j].sent)) fail("last flag misplaced");
          if (prp_dma_seg.last) begin
            jobs[j].waiting = 0;
            if (jobs[j].pos == jobs[j].xfer_off + jobs[j].xfer_len) begin
              jobs[j].done = 1;
              job_end[j] = cycle_count;
              ctx_job[jobs[j].ctx] = -1;
              xfers_done++;
            end
          end
        end
        if (prp_dma_seg.last && ctx_stop[jobs[j].ctx]) stop_end(j);
      end
    end
  end

  // Commands run their transfers in order, each on a free context
  int cmd_next_xfer_off[$];
  int cmd_busy[$];
  int cmd_xfer_lens[$][$];
  int cmd_skip[$];
  int cmd_after[$];
  int cmd_ready_at[$];
  int cmd_done_cycle[$];
  int cmd_start[$];
  int cmd_first_read[$];
  bit ctx_lowest = 0;
  int xfer_gap = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (ctx_rest[k]) if (ctx_rest[k] > 0) ctx_rest[k]--;
      foreach (jobs[j]) begin
        if (!jobs[j].done && !jobs[j].waiting && ctx_stop[jobs[j].ctx]) stop_end(j);
        if (!jobs[j].done && !jobs[j].waiting && req_q.size() < 2 && rnd(2) == 0) send_chunk(j);
        if (jobs[j].done && !jobs[j].retired) begin
          jobs[j].retired = 1;
          if (jobs[j].err) begin
            // Later transfers of a failed command are not issued
            cmd_next_xfer_off[jobs[j].cmd] = cmds[jobs[j].cmd].total;
            xfers_done += cmd_xfer_lens[jobs[j].cmd].size();
            cmd_xfer_lens[jobs[j].cmd] = {};
          end
          cmd_busy[jobs[j].cmd] = 0;
          cmd_ready_at[jobs[j].cmd] = cycle_count + xfer_gap;
          if (cmd_xfer_lens[jobs[j].cmd].size() == 0) cmd_done_cycle[jobs[j].cmd] = cycle_count;
        end
      end
      foreach (cmds[i]) begin
        if (!cmd_busy[i] && cmd_xfer_lens[i].size() > 0 && cycle_count >= cmd_ready_at[i] &&
            (cmd_after[i] < 0 || cmd_done_cycle[cmd_after[i]] >= 0)) begin
          int free_ctx;
          free_ctx = -1;
          for (int k = 0; k < NUM_XCTX; k++)
          if (ctx_job[k] < 0 && ctx_rest[k] == 0 && free_ctx < 0 && (ctx_lowest || rnd(3) == 0))
            free_ctx = k;
          if (free_ctx >= 0) begin
            job_t jb;
            jb.cmd = i;
            jb.ctx = free_ctx;
            jb.xfer_off = cmd_next_xfer_off[i];
            jb.xfer_len = cmd_xfer_lens[i].pop_front();
            // A skipped stretch makes the transfer start where the command's walk did not stop
            if (jb.xfer_off != 0 && cmd_skip[i] != 0) begin
              cmd_next_xfer_off[i] += cmd_skip[i];
              jb.xfer_off += cmd_skip[i];
              jb.xfer_len -= cmd_skip[i];
              cmd_skip[i] = 0;
            end
            ctx_cmds[free_ctx].push_back(i);
            jb.pos = jb.xfer_off;
            jb.sent = jb.xfer_off;
            jb.waiting = 0;
            jb.done = 0;
            jb.err = 0;
            jb.retired = 0;
            cmd_next_xfer_off[i] += jb.xfer_len;
            jobs.push_back(jb);
            ctx_job[free_ctx] = jobs.size() - 1;
            if (cmd_start[i] < 0) cmd_start[i] = cycle_count;
            cmd_busy[i] = 1;
          end
        end
      end
    end
  end

  // Commands of random shape on random functions
  task automatic add_random_cmds(int count);
    for (int i = 0; i < count; i++) begin
      int f;
      int tot;
      f   = rnd(NUM_FUNC);
      tot = 4 * (1 + rnd(rnd(2) ? 1024 : 20000));
      add_cmd(f, tot, 4 * rnd(1024 * (f == 3 ? 2 : 1)), 8 * rnd(512 * (f == 3 ? 2 : 1)), (rnd(8
              ) == 0) ? 8 * rnd(512) : 0, 1 + rnd(4));
    end
  endtask

  task automatic add_cmd(int func, int total, int off1, int list_off, int chain_off, int nxfer);
    cmd_t c;
    int lens[$];
    int left = total;
    int ci = cmds.size();
    c.tag = ci;
    cmds.push_back(c);
    build_cmd(ci, func, total, off1, list_off, chain_off);
    ref_walk(ci);
    for (int k = 0; k < nxfer - 1 && left > 4; k++) begin
      int l = 4 * (1 + rnd(left / 4 - 1));
      if (l >= left) break;
      lens.push_back(l);
      left -= l;
    end
    lens.push_back(left);
    cmd_next_xfer_off.push_back(0);
    cmd_busy.push_back(0);
    cmd_xfer_lens.push_back(lens);
    cmd_skip.push_back(0);
    cmd_after.push_back(-1);
    cmd_ready_at.push_back(0);
    cmd_done_cycle.push_back(-1);
    cmd_start.push_back(-1);
    cmd_first_read.push_back(-1);
    cmd_end.push_back(-1);
    xfers_total += lens.size();
  endtask

  // Two transfers, the second starting skip bytes past the end of the first
  task automatic add_cmd_skip(int func, int total, int off1, int list_off, int chain_off,
                              int first_len, int skip);
    int ci = cmds.size();
    add_cmd(func, total, off1, list_off, chain_off, 1);
    cmd_xfer_lens[ci] = {first_len, total - first_len};
    cmd_skip[ci] = skip;
    xfers_total++;
    cmds[ci].expect_err_at = first_len + skip;
    cmds[ci].expect_status = ST_DATA_XFER_ERROR;
  endtask

  // Moves the k-th data pointer of a command off its page alignment
  task automatic corrupt_entry(int ci, int k);
    longint unsigned want = cmds[ci].ptrs[k];
    foreach (host_mem[q])
      if (host_mem[q] == want) begin
        host_mem[q] = want + 64'h40;
        break;
      end
    ref_walk(ci);
  endtask

  // List reads of the chosen commands translate slowly, so one is pending when the walk fails
  task automatic slow_lists(int ci, int cycles);
    foreach (cmds[ci].list_start[k]) begin
      slow_page[cmds[ci].list_start[k]>>12]   = cycles;
      slow_page[(cmds[ci].list_end[k]-1)>>12] = cycles;
    end
  endtask

  // Walks that fail while a list read of their context is chosen but not yet sent
  int race_cmds[$];
  int bad_cmds[$];
  int race_hits[int];
  int stale_pending = 0;

  always @(posedge clk) begin
    if (rst_n && dut.s3_valid_q && dut.s3_step_q == 3'd0) begin
      int c;
      int j;
      c = int'(dut.s3_ctx_q);
      j = ctx_job[c];
      if (j >= 0 && int'(dut.u_fetch.state_q[c]) inside {1, 2, 3}) begin
        if (!race_hits.exists(jobs[j].cmd)) race_hits[jobs[j].cmd] = 0;
        race_hits[jobs[j].cmd]++;
      end
    end
  end

  // Stops the transfer of command ci on its context. Reads of the command still unanswered become
  // lost or late, and so do reads of function 0 sent in the next 8 cycles.
  task automatic orphan_stop(int k, int ci);
    ctx_stop[k] = 1;
    orphan_stops++;
    late_until = cycle_count + 8;
    for (int i = reads.size() - 1; i >= 0; i--) begin
      if (reads[i].cmd == ci && reads[i].sent == 0 && i != rx_read) begin
        if (orphan_mode == 1) begin
          lost_at[int'(reads[i].tag)] = cycle_count;
          reads.delete(i);
          if (rx_read > i) rx_read--;
        end else begin
          reads[i].late = 1;
          reads[i].wait_cycles = late_cycles;
        end
      end
    end
    foreach (tx_pipe[i]) begin
      if (tx_pipe[i].cmd == ci && !tx_pipe[i].hosted) begin
        tx_pipe[i].late = 1;
        tx_pipe[i].lost = (orphan_mode == 1);
        tx_pipe[i].wait_cycles = late_cycles;
      end
    end
  endtask

  // Stop between two chunks of command ci while a list read of it is open and unanswered
  task automatic stop_between_chunks(int ci);
    wait (rst_n);
    forever begin
      @(posedge clk);
      for (int k = 0; k < NUM_XCTX; k++) begin
        int j;
        bit open;
        j = ctx_job[k];
        if (j < 0 || jobs[j].cmd != ci || jobs[j].waiting || jobs[j].done ||
            jobs[j].pos == jobs[j].xfer_off || int'(dut.u_fetch.state_q[k]) != 4)
          continue;
        open = 0;
        foreach (reads[i]) if (reads[i].cmd == ci && reads[i].sent == 0 && i != rx_read) open = 1;
        foreach (tx_pipe[i]) if (tx_pipe[i].cmd == ci) open = 1;
        if (open) begin
          orphan_stop(k, ci);
          return;
        end
      end
    end
  endtask

  // Stop command ci kind cycles after its context shows a read translated (kind 0 to 2), or
  // kind - 3 cycles after it shows the read sent. The offset of the stop from the cycle the read
  // is first seen sent is counted, or -100 when it is never sent.
  task automatic stop_near_issue(int ci, int kind);
    int k;
    int stop_cycle;
    int seen_cycle;
    k = -1;
    while (k < 0) begin
      @(posedge clk);
      foreach (ctx_job[c])
      if (ctx_job[c] >= 0 && jobs[ctx_job[c]].cmd == ci && jobs[ctx_job[c]].pos > 0) k = c;
      if (cmd_done_cycle[ci] >= 0) return;
    end
    while (int'(dut.u_fetch.state_q[k]) != ((kind < 3) ? 3 : 4)) begin
      @(posedge clk);
      if (ctx_job[k] < 0 || jobs[ctx_job[k]].cmd != ci) return;
    end
    seen_cycle = (kind < 3) ? -1 : cycle_count;
    repeat ((kind < 3) ? kind : kind - 3) begin
      @(posedge clk);
      if (seen_cycle < 0 && int'(dut.u_fetch.state_q[k]) == 4) seen_cycle = cycle_count;
    end
    // Not while a chunk request is on its way to the walker. A kept walk that continues after a
    // stop reports the abandon of its read as its own error.
    while (ctx_job[k] >= 0 && jobs[ctx_job[k]].waiting && !dut.active_q[k]) begin
      @(posedge clk);
      if (seen_cycle < 0 && int'(dut.u_fetch.state_q[k]) == 4) seen_cycle = cycle_count;
    end
    if (ctx_job[k] < 0 || jobs[ctx_job[k]].cmd != ci) return;
    stop_cycle = cycle_count;
    orphan_stop(k, ci);
    for (int i = 0; i < 50 && seen_cycle < 0; i++) begin
      @(posedge clk);
      if (int'(dut.u_fetch.state_q[k]) == 4) seen_cycle = cycle_count;
    end
    if (seen_cycle < 0) stop_offsets[-100]++;
    else stop_offsets[stop_cycle-seen_cycle]++;
  endtask

  function automatic bit cmd_failed(int ci);
    foreach (jobs[j]) if (jobs[j].cmd == ci && jobs[j].err) return 1;
    return 0;
  endfunction

  function automatic int unsigned hash_seed(string s);
    int unsigned h = 32'h811c9dc5;
    for (int i = 0; i < s.len(); i++) h = (h ^ s[i]) * 32'h0100_0193;
    return h;
  endfunction

  initial begin
    string seed_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "prp_walk";
    if (!$value$plusargs("seed=%s", seed_name)) seed_name = "seed_gentle_rain";
    seed_value = hash_seed(seed_name);
    void'($urandom(seed_value));
    for (int k = 0; k < NUM_XCTX; k++) ctx_job[k] = -1;
    for (int f = 0; f < NUM_FUNC; f++) begin
      regs_fn_cc[f] = '0;
      fn_rid[f] = 16'h0100 + 16'(f);
      life_fn_gen[f] = 8'(f + 3);
      fn_mrrs[f] = 3'(f % 3);
    end
    regs_fn_cc[3][10:7] = 4'd1;
    fw_glb_cfg = '0;
    fw_glb_cfg.read_timeout = 24'd2000;
    fw_glb_cfg.quarantine_timeout = 24'd6000;

    if (test_name == "prp_walk") begin
      // Corner cases of the layout
      add_cmd(0, 4096, 0, 0, 0, 1);
      add_cmd(0, 512, 4092, 0, 0, 1);
      add_cmd(1, 8192, 'h104, 0, 0, 2);
      add_cmd(0, 16384, 0, 0, 0, 2);
      add_cmd(0, 16384, 'h800, 'h300, 0, 3);
      add_cmd(2, 65536, 'h20c, 'hff0, 0, 4);
      add_cmd(1, 131072, 'h44, 'hfe8, 0, 5);
      add_cmd(0, 1024 * 1024, 'h10, 'hf00, 0, 6);
      add_cmd(3, 40960, 'h1ff4, 'h1ff0, 0, 3);
      // A next list page pointer with an offset ends the walk
      add_cmd(2, 65536, 'h30, 'hfd0, 'h100, 2);
      add_cmd(3, 12288, 'h1000, 0, 0, 2);
      add_random_cmds(60);
    end else if (test_name == "prp_tx_stall") begin
      tx_stall = 1;
      add_random_cmds(60);
    end else if (test_name == "prp_errors") begin
      cmd_t c;
      add_cmd(0, 4096, 2, 0, 0, 1);
      add_cmd(0, 8192, 'h100, 0, 0, 2);
      cmds[1].prp2 += 64'h200;
      ref_walk(1);
      add_cmd(1, 32768, 'h40, 'h100, 0, 2);
      cmds[2].prp2 += 64'h4;
      ref_walk(2);
      add_cmd(1, 65536, 0, 'h80, 0, 3);
      host_mem[(cmds[3].prp2>>3)+5] += 64'h10;
      ref_walk(3);
      add_cmd(2, 65536, 'h8, 'hff0, 0, 3);
      host_mem[(cmds[4].prp2>>3)+1] += 64'h4;
      ref_walk(4);
      add_cmd(3, 24576, 'h1000, 0, 0, 2);
      ref_walk(5);
      // Chain into the last qword of the next list page
      add_cmd(2, 65536, 'h10, 'hff8 - 'h8, 'h100, 2);
      host_mem[(cmds[6].prp2>>3)+1] = (host_mem[(cmds[6].prp2>>3)+1] & ~64'hfff) | 64'hff8;
      // The last qword itself points back at the real entries, so following it would not fail
      host_mem[((host_mem[(cmds[6].prp2>>3)+1]&~64'hfff)+64'hff8)>>3] =
          (host_mem[(cmds[6].prp2>>3)+1] & ~64'hfff) + 64'h100;
      ref_walk(6);
      if (cmds[6].expect_err_at < 0) fail("reference missed the chain into the last qword");
      // Refused translation of a list page
      add_cmd(0, 65536, 0, 'h40, 0, 2);
      refuse_page[cmds[7].prp2>>12] = 1;
      cmds[7].expect_err_at = 4096;
      cmds[7].expect_status = ST_DATA_XFER_ERROR;
      // A good command after the failures
      add_cmd(1, 20480, 'h24, 'h18, 0, 2);
      if (cmds[5].expect_err_at >= 0) fail("reference marked a good MPS 8 KiB command bad");
    end else if (test_name == "prp_cpl_len0") begin
      // The first list read is answered by a completion with Length 0, which means 1,024 dwords and
      // cannot carry a 512-byte block, so the transfer ends with Data Transfer Error
      fn_mrrs[2] = 3'd2;
      add_cmd(2, 1024 * 1024, 0, 0, 0, 1);
      len0_first = 1;
      cmds[0].expect_err_at = 4096;
      cmds[0].expect_status = ST_DATA_XFER_ERROR;
      add_cmd(1, 32768, 'h40, 'h100, 0, 2);
    end else if (test_name == "prp_bme") begin
      // A cut read that is not ended at once would hang past the watchdog
      fw_glb_cfg.read_timeout = 24'hff_ffff;
      // Long list walks on every function, function 1 loses bus mastering early on
      for (int i = 0; i < 16; i++) begin
        add_cmd(i % NUM_FUNC, (i % NUM_FUNC == 1) ? 2048 * 1024 : 256 * 1024, 4 * rnd(1024),
                8 * rnd(512), 0, 1 + rnd(4));
      end
      fork
        begin
          wait (rst_n);
          repeat (200) @(posedge clk);
          // Cleared while a list read of function 1 waits at TX, which holds it until it is cut
          forever begin
            bit found;
            @(negedge clk);
            found = 0;
            foreach (tx_pipe[k]) if (cmds[tx_pipe[k].cmd].func == 1) found = 1;
            if (found || cycle_count > 5000) break;
          end
          tx_port_hold = 1;
          fn_bme[1] <= 1'b0;
          @(posedge clk);
          bme_cut_cycle = cycle_count;
          bme_cut_func  = 1;
          repeat (3) @(posedge clk);
          tx_port_hold = 0;
        end
      join_none
    end else if (test_name == "prp_stale") begin
      // Function 1 is reset in the middle of long list walks. A walk of the old generation reads
      // no more list blocks and must end with an error segment, or its transfer never finishes.
      for (int i = 0; i < 16; i++) begin
        add_cmd(i % NUM_FUNC, (i % NUM_FUNC == 1) ? 2048 * 1024 : 256 * 1024, 4 * rnd(1024),
                8 * rnd(512), 0, 1 + rnd(4));
      end
      fork
        begin
          wait (rst_n);
          repeat (200) @(posedge clk);
          stale_func = 1;
          life_fn_gen[1] <= life_fn_gen[1] + 1'b1;
        end
      join_none
    end else if (test_name == "prp_err_race" || test_name == "prp_err_race_stall") begin
      // Each error the walker finds ends a transfer while the list read behind it is pending, in a
      // list held in one page and in one that chains. Reads of a walk that failed at intake would
      // leave after its error.
      tx_stall = (test_name == "prp_err_race_stall");
      // Invalid PRP Offset from the 20th list entry, no chain and chained
      add_cmd(0, 64 * 4096, 0, 0, 0, 1);
      corrupt_entry(0, 20);
      add_cmd(0, 64 * 4096, 'h10, 'hfa0, 0, 1);
      corrupt_entry(1, 20);
      race_cmds = {0, 1};
      // Chain into the last qword of the next list page, whose qword points back at real entries
      add_cmd(0, 64 * 4096, 0, 'hfa0, 'h100, 1);
      begin
        longint unsigned slot;
        longint unsigned next;
        slot = ((cmds[2].prp2 >> 12) << 12) + 'hff8;
        next = (host_mem[slot>>3] & ~64'hfff) | 64'hff8;
        host_mem[slot>>3] = next;
        host_mem[next>>3] = (next & ~64'hfff) + 64'h100;
      end
      ref_walk(2);
      if (cmds[2].expect_err_at < 0) fail("reference missed the chain into the last qword");
      // Invalid PRP Offset from PRP1 off dword alignment, no chain and chained
      add_cmd(1, 16 * 4096, 'h100, 0, 0, 1);
      cmds[3].prp1 += 2;
      ref_walk(3);
      add_cmd(1, 16 * 4096, 'h100, 'hfc0, 0, 1);
      cmds[4].prp1 += 2;
      ref_walk(4);
      // Data Transfer Error from a transfer that does not continue the walk, no chain and chained
      add_cmd_skip(1, 16 * 4096, 0, 0, 0, 8192, 4096);
      add_cmd_skip(1, 16 * 4096, 0, 'hfe0, 0, 8192, 4096);
      // Data Transfer Error from a list page whose translation is refused: the chained page, and
      // the second granule of an 8 KiB list page
      add_cmd(0, 32 * 4096, 0, 'hfa0, 0, 1);
      begin
        longint unsigned second;
        second = host_mem[(((cmds[7].prp2>>12)<<12)+'hff8)>>3];
        refuse_page[second>>12] = 1;
        cmds[7].expect_err_at = 4096 * 12;
        cmds[7].expect_status = ST_DATA_XFER_ERROR;
      end
      add_cmd(3, 40 * 8192, 0, 'h0f00, 0, 1);
      refuse_page[(cmds[8].prp2>>12)+1] = 1;
      cmds[8].expect_err_at = 8192 * 33;
      cmds[8].expect_status = ST_DATA_XFER_ERROR;
      // Command Abort Requested: function 2 is reset while a list read of its walk is pending
      add_cmd(2, 256 * 4096, 0, 0, 0, 1);
      add_cmd(2, 256 * 4096, 'h20, 'hfa0, 0, 1);
      // A next list page pointer 100h into its page ends the walk there, and nothing of that page
      // may be read
      add_cmd(1, 64 * 4096, 0, 'hf00, 'h100, 1);
      if (cmds[11].expect_err_at != 4096 * 32) fail("reference missed the next list page offset");
      // The first two fetch slower than they walk, so the walker waits on every block and the next
      // read is always pending when it reaches the bad entry
      foreach (cmds[i]) if (i != 7 && i != 8) slow_lists(i, (i < 2) ? 150 : 40);
      fork
        begin
          int c;
          wait (rst_n);
          c = -1;
          for (int cyc = 0; cyc < 20000 && c < 0; cyc++) begin
            @(posedge clk);
            foreach (ctx_job[k])
            if (ctx_job[k] >= 0 && jobs[ctx_job[k]].cmd == 9 && jobs[ctx_job[k]].pos > 4096 &&
                int'(dut.u_fetch.state_q[k]) == 2)
              c = k;
          end
          if (c >= 0) begin
            stale_pending = 1;
            stale_func = 2;
            life_fn_gen[2] <= life_fn_gen[2] + 1'b1;
          end
        end
      join_none
    end else if (test_name == "prp_xfer_stop") begin
      // The DMA side stops transfers in the middle of long list walks, mostly while a list read of
      // the context is being prepared. The walk must still close its open chunk.
      for (int i = 0; i < 24; i++)
      add_cmd(i % NUM_FUNC, 512 * 1024, 4 * rnd(1024), 8 * rnd(512), 0, 1 + rnd(3));
      foreach (cmds[i]) slow_lists(i, 30);
      fork
        begin
          wait (rst_n);
          forever begin
            @(posedge clk);
            for (int k = 0; k < NUM_XCTX; k++) begin
              int j;
              bit pending;
              j = ctx_job[k];
              pending = int'(dut.u_fetch.state_q[k]) inside {1, 2, 3};
              if (j >= 0 && !ctx_stop[k] && !jobs[j].done && jobs[j].pos > jobs[j].xfer_off && rnd(
                      jobs[j].waiting ? (pending ? 200 : 2000) : 4
                  ) == 0) begin
                ctx_stop[k] = 1;
                if (pending) stop_pending++;
                if (jobs[j].waiting) stop_active++;
                else stop_kept++;
                if (pending && !jobs[j].waiting) stop_kept_pending++;
              end
            end
          end
        end
      join_none
    end else if (test_name == "prp_read_leave") begin
      // Chained lists read in 128-byte blocks while the port is stalled for all but 12 of every
      // 600 cycles, so a prefetch read waits in the transmit unit as its walk ends. Walks end on a
      // misaligned entry, by a stop or normally, in commands of one to three transfers.
      tx_stall = 1;
      tx_stall_period = 600;
      tx_stall_open = 12;
      for (int f = 0; f < NUM_FUNC; f++) fn_mrrs[f] = 3'd0;
      for (int i = 0; i < 24; i++) begin
        add_cmd(i % NUM_FUNC, 256 * 1024, 4 * rnd(1024), 'hfc0 - 8 * rnd(24), 0, 1 + rnd(3));
        if (i % 3 == 0) corrupt_entry(i, 10 + rnd(40));
        if (i % 3 == 1) stop_cmds[i] = 1;
      end
      fork
        begin
          wait (rst_n);
          forever begin
            @(negedge clk);
            for (int k = 0; k < NUM_XCTX; k++) begin
              int j;
              j = ctx_job[k];
              if (j >= 0 && stop_cmds.exists(jobs[j].cmd) && !ctx_stop[k] && !jobs[j].done &&
                  jobs[j].pos > jobs[j].xfer_off + 16384 && rnd(jobs[j].waiting ? 400 : 20) == 0) begin
                ctx_stop[k] = 1;
                stop_active++;
              end
            end
          end
        end
      join_none
    end else if (test_name == "prp_stop_kept") begin
      // A transfer is stopped in the cycle a chunk request that continues its kept walk reaches
      // the walker, while the walk's next list block waits for that chunk. The walk must close
      // the chunk without an error of its own.
      for (int i = 0; i < 32; i++)
      add_cmd(i % NUM_FUNC, 512 * 1024, 4 * rnd(1024), 8 * rnd(512), 0, 1);
      foreach (cmds[i]) slow_lists(i, 2 + rnd(6));
      fork
        begin
          wait (rst_n);
          forever begin
            int k;
            @(negedge clk);
            k = int'(dut.in_s1_req_q.ctx);
            if (dut.in_s1_valid_q && dut.keep_q[k] && !dut.active_q[k] &&
                int'(dut.u_fetch.state_q[k]) == 3 && ctx_job[k] >= 0 && !ctx_stop[k] &&
                stop_kept < 24) begin
              ctx_stop[k] = 1;
              stop_kept++;
            end
          end
        end
      join_none
    end else if (test_name == "prp_quar_tag") begin
      // Function 0's first list read is lost and its tag stays quarantined for far longer than the
      // test. Function 1 then runs twenty list commands one after another, every one of them on the
      // lowest free context, which is the one the lost read was sent from.
      fw_glb_cfg.quarantine_timeout = 24'd1_000_000;
      ctx_lowest = 1;
      lost_first = 1;
      lost_cycles = 60000;
      add_cmd(0, 32768, 0, 0, 0, 1);
      cmds[0].expect_err_at = 4096;
      cmds[0].expect_status = ST_DATA_XFER_ERROR;
      for (int i = 1; i <= 20; i++) begin
        add_cmd(1, 24576, 0, 8 * rnd(500), 0, 1);
        cmd_after[i] = i - 1;
      end
    end else if (test_name == "prp_cpl_bad_beat") begin
      // Function 1's walks leave its list entries in the ring of context 0. Each command of
      // function 0 then takes that context, and its first list read of 128 bytes is answered by one
      // two-beat completion whose first beat fails a check. Unwritten slots would hand function
      // 1's pages to function 0.
      ctx_lowest = 1;
      fn_mrrs[0] = 3'd0;
      for (int v = 0; v < 3; v++) begin
        add_cmd(1, 65536, 0, 0, 0, 1);
        if (cmds.size() > 1) cmd_after[cmds.size()-1] = cmds.size() - 2;
        add_cmd(0, 131072, 0, 0, 0, 1);
        cmd_after[cmds.size()-1] = cmds.size() - 2;
        bad_cpl_at[cmds[cmds.size()-1].prp2] = v + 1;
        bad_cmds.push_back(cmds.size() - 1);
        cmds[cmds.size()-1].expect_err_at = 4096;
        cmds[cmds.size()-1].expect_status = ST_DATA_XFER_ERROR;
      end
      // A good command of function 0 on the same context afterwards
      add_cmd(0, 65536, 0, 'h40, 0, 2);
      cmd_after[cmds.size()-1] = cmds.size() - 2;
    end else if (test_name == "prp_xfer_end") begin
      // Commands split into several XFERs, with a pause between them, so a prefetch read chosen
      // just before a transfer ends and held at TX is seen while no transfer of its command runs
      xfer_gap = 50;
      for (int i = 0; i < 24; i++)
      add_cmd(0, 1024 * 1024, 4 * rnd(1024), 8 * rnd(512), 0, 6 + rnd(6));
    end else if (test_name == "prp_orphan_lost" || test_name == "prp_orphan_late") begin
      // Function 0's transfer is stopped between chunks while a list read of it is open, and that
      // read is never answered or answered late. Function 1's commands then run one after another
      // on the lowest free context, which is the one the read was sent from.
      fw_glb_cfg.read_timeout = 24'd30000;
      ctx_lowest = 1;
      orphan_mode = (test_name == "prp_orphan_lost") ? 1 : 2;
      tx_direct = 1;
      late_cycles = 1000;
      add_cmd(0, 1024 * 1024, 0, 0, 0, 1);
      for (int i = 1; i <= 8; i++) begin
        add_cmd(1, 65536, 0, 8 * rnd(500), 0, 1);
        cmd_after[i] = i - 1;
      end
      fork
        stop_between_chunks(0);
      join_none
    end else if (test_name == "prp_orphan_sweep") begin
      // Function 0's transfers are stopped in cycles around the issue of a list read, whose answer
      // then comes late. Each is followed by a command of function 1.
      fw_glb_cfg.read_timeout = 24'd30000;
      ctx_lowest = 1;
      orphan_mode = 2;
      tx_direct = 1;
      late_cycles = 200;
      for (int i = 0; i < 36; i++) begin
        add_cmd(0, 256 * 1024, 0, 8 * rnd(400), 0, 1);
        if (i > 0) cmd_after[2*i] = 2 * i - 1;
        add_cmd(1, 65536, 0, 8 * rnd(500), 0, 1);
        cmd_after[2*i+1] = 2 * i;
      end
      // Most of these stops catch the walk before the block it needs next has arrived, so the
      // stopped walk waits for the late answer itself. The last four stop between chunks with a
      // prefetch read open, whose late answer then comes while other walks hold the context.
      fork
        begin
          for (int i = 0; i < 32; i++) stop_near_issue(2 * i, i % 8);
          for (int i = 32; i < 36; i++) stop_between_chunks(2 * i);
        end
      join_none
    end else if (test_name == "prp_quarantine") begin
      // The list read times out and its completion comes long after both transfers have ended
      add_cmd(0, 65536, 0, 'h40, 0, 1);
      delay_first = 1;
      delay_first_cycles = 8000;
      cmds[0].expect_err_at = 4096;
      cmds[0].expect_status = ST_DATA_XFER_ERROR;
      add_cmd(1, 65536, 0, 'h40, 0, 1);
    end else if (test_name == "prp_timeout") begin
      add_cmd(0, 65536, 0, 'h40, 0, 1);
      delay_first = 1;
      cmds[0].expect_err_at = 4096;
      cmds[0].expect_status = ST_DATA_XFER_ERROR;
      add_cmd(1, 65536, 0, 'h40, 0, 1);
    end else begin
      $display("TEST FAILED: %s: unknown test", test_name);
      $fatal(1);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    for (int cyc = 0; cyc < WATCHDOG; cyc++) begin
      @(posedge clk);
      if (xfers_done == xfers_total && reads.size() == 0 && atc_q.size() == 0 && atc_open == 0 &&
          prp_fn_busy == '0)
        break;
      // A quarantined list read must not keep its function busy, or the function's reset waits
      if (test_name == "prp_quarantine" && xfers_done == xfers_total && reads.size() != 0) begin
        quar_wait++;
        if (quar_wait == 50) begin
          quar_checked = 1;
          if (prp_fn_busy != '0) fail("function busy while only a quarantined list read is held");
        end
      end
    end
    repeat (50) @(posedge clk);

    if (xfers_done != xfers_total)
      fail($sformatf("hang: %0d of %0d transfers done", xfers_done, xfers_total));
    if (atc_open != 0) fail($sformatf("%0d list translations not released", atc_open));
    if (prp_fn_busy != '0) fail("function busy after the end");
    if (reads_seen == 0 && test_name != "prp_errors") fail("no list read seen");
    if (test_name == "prp_cpl_len0") begin
      bit failed0;
      failed0 = 0;
      foreach (jobs[j]) if (jobs[j].cmd == 0 && jobs[j].err) failed0 = 1;
      if (len0_reads != 1) fail("no list completion with Length 0 was sent");
      if (!failed0) fail("list completion with Length 0 did not fail its transfer");
    end
    if (test_name == "prp_bme" && bme_errors == 0)
      fail("no transfer of the function without bus mastering ended with an error");
    if (test_name == "prp_bme") begin
      $display("prp: %0d list reads cut at TX", bme_cut_reads);
      if (bme_cut_reads == 0) fail("no list read of function 1 was open to be cut");
    end
    if (test_name == "prp_quarantine" && !quar_checked)
      fail("the transfers did not end while the list read was quarantined");
    if (race_cmds.size() > 0) begin
      $display("prp: %0d walks failed with a list read pending", race_hits.num());
      foreach (race_cmds[k])
      if (!race_hits.exists(race_cmds[k]))
        fail($sformatf("command %0d failed with no list read pending", race_cmds[k]));
      foreach (cmds[i])
      if (i != 9 && i != 10 && !cmd_failed(i)) fail($sformatf("command %0d did not fail", i));
      if (!stale_pending) fail("function 2 was not reset while a list read was pending");
      if (stale_errors == 0) fail("no walk of function 2 ended with Command Abort Requested");
    end
    if (test_name == "prp_xfer_stop") begin
      $display(
          "prp: %0d transfers stopped, %0d with a list read being prepared, %0d between chunks",
          stop_active + stop_kept, stop_pending, stop_kept);
      if (stop_kept_pending == 0)
        fail("no transfer was stopped between chunks while a list read was being prepared");
      if (stop_pending == 0) fail("no transfer was stopped while a list read was being prepared");
      if (stop_active == 0) fail("no transfer was stopped with a chunk open");
      if (stop_kept == 0) fail("no transfer was stopped between chunks");
    end
    if (test_name == "prp_read_leave") begin
      int failed;
      failed = 0;
      foreach (cmds[i]) if (cmd_failed(i)) failed++;
      $display("prp: %0d transfers stopped, %0d commands failed, longest wait at TX %0d cycles",
               stop_active, failed, tx_longest_wait);
      if (stop_active == 0) fail("no transfer was stopped");
      if (tx_longest_wait < 300) fail("no list read waited long at TX");
    end
    if (test_name == "prp_stop_kept") begin
      $display("prp: %0d transfers stopped as a chunk request continued a kept walk", stop_kept);
      if (stop_kept == 0) fail("no transfer was stopped as a chunk request continued a kept walk");
    end
    if (test_name == "prp_quar_tag") begin
      int last_done;
      last_done = 0;
      foreach (cmd_done_cycle[i]) if (cmd_done_cycle[i] > last_done) last_done = cmd_done_cycle[i];
      $display("prp: lost read tag %0d, last command done at cycle %0d", lost_tag, last_done);
      if (lost_tag < 0) fail("no list read of function 0 was lost");
      if (!lost_answered) fail("the lost read was never answered");
      if (!cmd_failed(0)) fail("the command of the lost read did not fail");
      // Far below the quarantine time and the late answer
      if (last_done == 0 || last_done > 30000)
        fail($sformatf("commands of function 1 done only at cycle %0d", last_done));
      foreach (ctx_cmds[0][k]) if (ctx_cmds[0][k] == 1) lost_tag = -2;
      if (lost_tag != -2) fail("function 1 never ran on the context of the lost read");
    end
    if (orphan_mode != 0) begin
      int worst;
      worst = 0;
      foreach (cmds[i]) begin
        if (cmds[i].func != 1 || cmds[i].list_start.size() == 0) continue;
        if (cmd_first_read[i] < 0) begin
          fail($sformatf("command %0d of function 1 sent no list read", i));
        end else if (cmd_first_read[i] - cmd_start[i] > worst) begin
          worst = cmd_first_read[i] - cmd_start[i];
        end
      end
      $display(
          "prp: %0d stops, %0d reads lost, %0d late answers inside another walk, first list read after at most %0d cycles",
          orphan_stops, lost_at.num(), late_in_walk, worst);
      if (worst > first_read_bound)
        fail($sformatf("a command of function 1 waited %0d cycles for its first list read", worst));
      if (test_name == "prp_orphan_sweep") begin
        foreach (stop_offsets[d]) $display("prp: stop offset %0d: %0d", d, stop_offsets[d]);
        begin
          bit early;
          early = 0;
          foreach (stop_offsets[d]) if (d <= -2) early = 1;
          if (!early) fail("no stop two or more cycles before a read was sent");
        end
        for (int d = -1; d <= 4; d++)
        if (!stop_offsets.exists(d))
          fail($sformatf("no stop at offset %0d from the read's issue", d));
      end else begin
        bit on_zero;
        on_zero = 0;
        foreach (ctx_cmds[0][k]) if (ctx_cmds[0][k] == 1) on_zero = 1;
        if (!on_zero) fail("function 1 did not run on the context of the stopped walk");
        if (orphan_stops != 1) fail("the walk was not stopped with a list read open");
      end
      if (orphan_mode == 1 && lost_at.num() == 0) fail("no list read was lost");
      if (orphan_mode == 2 && late_in_walk == 0)
        fail("no late answer arrived while another walk held the context");
    end
    if (test_name == "prp_cpl_bad_beat") begin
      $display("prp: %0d completions with a bad first beat sent", bad_cpl_sent);
      if (bad_cpl_sent != 3) fail("not every bad completion was sent");
      foreach (bad_cmds[k])
      if (!cmd_failed(bad_cmds[k])) fail($sformatf("command %0d did not fail", bad_cmds[k]));
      foreach (bad_cmds[k]) begin
        bit on_zero;
        on_zero = 0;
        foreach (ctx_cmds[0][i]) if (ctx_cmds[0][i] == bad_cmds[k]) on_zero = 1;
        if (!on_zero) fail($sformatf("command %0d did not run on context 0", bad_cmds[k]));
      end
    end
    if (test_name == "prp_xfer_end") $display("prp: %0d list reads offered late", late_reads);
    if (test_name == "prp_stale" && stale_errors == 0)
      fail("no list walk of the reset function ended with Command Abort Requested");
    if (test_name == "prp_timeout") begin
      bit failed0;
      failed0 = 0;
      foreach (jobs[j]) if (jobs[j].cmd == 0 && jobs[j].err) failed0 = 1;
      if (!failed0) fail("timed-out list read did not fail its transfer");
    end
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else begin
      $display("TEST FAILED: %s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
