// Unit testbench for the command tracker
module tb_track;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_POOL = 16;
  parameter int unsigned NUM_TAG = 256;
  localparam int unsigned WATCHDOG = 300000;

  logic clk;
  logic rst_n;

  logic fetch_track_sqe_valid;
  logic fetch_track_sqe_ready;
  sqe_msg_t fetch_track_sqe;
  logic fetch_track_express_valid;
  logic fetch_track_express_ready;
  sqe_msg_t fetch_track_express;
  logic be_cmd_valid;
  logic be_cmd_ready;
  be_cmd_t be_cmd;
  logic be_rsp_valid;
  logic be_rsp_ready;
  be_rsp_t be_rsp;
  logic track_qctx_cmd_valid;
  logic track_qctx_cmd_ready;
  qcmd_t track_qctx_cmd;
  logic qctx_track_rsp_valid;
  logic qctx_track_rsp_ready;
  qcmd_rsp_t qctx_track_rsp;
  logic track_dma_xfer_valid;
  logic track_dma_xfer_ready;
  xfer_req_t track_dma_xfer;
  logic track_dma_abort_valid;
  logic [TAG_W-1:0] track_dma_abort_tag;
  logic dma_track_done_valid;
  logic dma_track_done_ready;
  xfer_done_t dma_track_done;
  logic track_cpl_cqe_valid;
  logic track_cpl_cqe_ready;
  cqe_req_t track_cpl_cqe;
  logic cpl_track_free_valid;
  logic [TAG_W-1:0] cpl_track_free_tag;
  logic [NUM_FUNC-1:0][CPL_ROOM_W-1:0] cpl_track_room;
  logic track_arb_credit_valid;
  credit_rel_t track_arb_credit;
  logic track_arb_slot_valid;
  logic track_arb_slot_ready;
  slot_req_t track_arb_slot;
  logic arb_track_slot_grant_valid;
  logic [TAG_W-1:0] arb_track_slot_grant_tag;
  logic life_track_abort_valid;
  logic [FUNC_W-1:0] life_track_abort_func;
  logic track_life_abort_done_valid;
  logic [FUNC_W-1:0] track_life_abort_done_func;
  logic qctx_track_sqabort_valid;
  logic [QID_W-1:0] qctx_track_sqabort_sqid;
  logic track_qctx_sqabort_done_valid;
  logic track_fw_event_valid;
  logic track_fw_event_ready;
  fw_event_t track_fw_event;
  logic [NUM_FUNC-1:0] track_fn_busy;
  logic [NUM_FUNC-1:0] track_dma_fn_light;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;
  glb_cfg_t fw_glb_cfg;

  bnv_track #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_track_sqe_valid(fetch_track_sqe_valid),
      .fetch_track_sqe_ready(fetch_track_sqe_ready),
      .fetch_track_sqe(fetch_track_sqe),
      .fetch_track_express_valid(fetch_track_express_valid),
      .fetch_track_express_ready(fetch_track_express_ready),
      .fetch_track_express(fetch_track_express),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd_ready(be_cmd_ready),
      .be_cmd(be_cmd),
      .be_rsp_valid(be_rsp_valid),
      .be_rsp_ready(be_rsp_ready),
      .be_rsp(be_rsp),
      .track_qctx_cmd_valid(track_qctx_cmd_valid),
      .track_qctx_cmd_ready(track_qctx_cmd_ready),
      .track_qctx_cmd(track_qctx_cmd),
      .qctx_track_rsp_valid(qctx_track_rsp_valid),
      .qctx_track_rsp_ready(qctx_track_rsp_ready),
      .qctx_track_rsp(qctx_track_rsp),
      .track_dma_xfer_valid(track_dma_xfer_valid),
      .track_dma_xfer_ready(track_dma_xfer_ready),
      .track_dma_xfer(track_dma_xfer),
      .track_dma_abort_valid(track_dma_abort_valid),
      .track_dma_abort_tag(track_dma_abort_tag),
      .dma_track_done_valid(dma_track_done_valid),
      .dma_track_done_ready(dma_track_done_ready),
      .dma_track_done(dma_track_done),
      .track_cpl_cqe_valid(track_cpl_cqe_valid),
      .track_cpl_cqe_ready(track_cpl_cqe_ready),
      .track_cpl_cqe(track_cpl_cqe),
      .cpl_track_free_valid(cpl_track_free_valid),
      .cpl_track_free_tag(cpl_track_free_tag),
      .cpl_track_room(cpl_track_room),
      .track_arb_credit_valid(track_arb_credit_valid),
      .track_arb_credit(track_arb_credit),
      .track_arb_slot_valid(track_arb_slot_valid),
      .track_arb_slot_ready(track_arb_slot_ready),
      .track_arb_slot(track_arb_slot),
      .arb_track_slot_grant_valid(arb_track_slot_grant_valid),
      .arb_track_slot_grant_tag(arb_track_slot_grant_tag),
      .life_track_abort_valid(life_track_abort_valid),
      .life_track_abort_func(life_track_abort_func),
      .track_life_abort_done_valid(track_life_abort_done_valid),
      .track_life_abort_done_func(track_life_abort_done_func),
      .qctx_track_sqabort_valid(qctx_track_sqabort_valid),
      .qctx_track_sqabort_sqid(qctx_track_sqabort_sqid),
      .track_qctx_sqabort_done_valid(track_qctx_sqabort_done_valid),
      .track_fw_event_valid(track_fw_event_valid),
      .track_fw_event_ready(track_fw_event_ready),
      .track_fw_event(track_fw_event),
      .track_fn_busy(track_fn_busy),
      .track_dma_fn_light(track_dma_fn_light),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;

  // Knobs
  int unsigned ready_pct;
  int unsigned be_delay_max;
  int unsigned dma_delay_max;
  int unsigned xfer_max;
  int unsigned err_pct;
  int unsigned early_pct;
  int unsigned grant_delay;
  int unsigned free_delay_max;
  bit [NUM_FUNC-1:0] slot_hold;
  bit hold_func1;
  bit be_quiet;
  bit be_stall;
  bit dma_hold;
  int unsigned express_pct;
  // Express SQEs come on the fetch engine's express stream instead of the normal one
  bit express_stream;
  sqe_msg_t express_pend[$];
  int unsigned express_seen;
  int unsigned express_overtakes;
  int unsigned express_passed;
  int unsigned batch_first;
  int unsigned batch_count;
  int unsigned early_return[$];

  // Expected dispatch in SQE order
  typedef struct {
    sqe_msg_t msg;
    int unsigned accept_cycle;
    realtime accept_time;
  } sqe_rec_t;

  sqe_msg_t sqe_pend[$];
  sqe_rec_t be_exp[$];
  sqe_rec_t qc_exp[$];
  sqe_rec_t sqdel_exp[$];
  int unsigned sqe_total[NUM_FUNC];
  int unsigned credit_total[NUM_FUNC];
  int unsigned sqe_admin_total[NUM_FUNC];
  int unsigned credit_admin_total[NUM_FUNC];

  // One record per live tag, written from what the ports show
  typedef struct {
    bit live;
    sqe_msg_t msg;
    bit to_qctx;
    bit is_aer;
    int unsigned n_xfer;
    int unsigned next_xfer;
    bit xfer_wait;
    bit early;
    bit complete_sent;
    bit complete_taken;
    int unsigned ready_at;
    bit be_aborted;
    bit held;
    logic [STATUS_W-1:0] be_status;
    logic [31:0] dw0;
    logic [31:0] dw1;
    int unsigned dma_out;
    int unsigned dma_done;
    bit err;
    logic [STATUS_W-1:0] first_err;
    int unsigned trigger_cycle;
    bit slot_given;
    bit slot_returned;
    bit slot_requested;
    bit cqe_seen;
    bit timeout_seen;
    bit sq_deleted;
  } tag_rec_t;

  tag_rec_t tags[NUM_TAG];

  int unsigned commands_seen;
  int unsigned cqes_seen;
  int unsigned events_seen;
  int unsigned abort_done_seen[NUM_FUNC];
  int unsigned sqabort_done_seen;
  int unsigned sqdel_cqes;
  int unsigned dispatch_lat_max;
  bit aer_wait_seen;
  always @(posedge clk) if (rst_n && dut.list_append && dut.list_append_aer) aer_wait_seen <= 1'b1;
  int unsigned gen_change_cycle[NUM_FUNC];
  int unsigned last_cmd_cycle;
  int unsigned first_cmd_cycle;

  task automatic fail(input string why);
    errors++;
    $display("[%0d] ERROR %s", cycle, why);
    if (errors > 10) begin
      $display("TEST FAILED: %s: %s", test_name, why);
      $fatal(1);
    end
  endtask

  function automatic int unsigned global_sq(input int unsigned func, input int unsigned host);
    if (host == 0) return func;
    return NUM_FUNC + func * 4 + host - 1;
  endfunction

  function automatic sqe_msg_t make_sqe(input int unsigned func, input int unsigned host,
                                        input logic [7:0] opcode);
    sqe_msg_t m;
    for (int i = 0; i < SQE_W / 32; i++) m.sqe[i*32+:32] = $urandom();
    m.sqe[7:0] = opcode;
    m.func = FUNC_W'(func);
    m.gen = life_fn_gen[func];
    m.sqid = QID_W'(global_sq(func, host));
    m.host_sqid = HQID_W'(host);
    m.cqid = QID_W'(global_sq(func, host) ^ 1);
    m.express = 1'b0;
    return m;
  endfunction

  function automatic bit is_hw_admin(input sqe_msg_t m);
    return (m.sqid < NUM_FUNC) && (m.sqe[7:0] inside {8'h00, 8'h01, 8'h04, 8'h05});
  endfunction

  // Fetch side
  always @(posedge clk) begin
    if (rst_n) begin
      if ((fetch_track_sqe_valid && fetch_track_sqe_ready) ||
          (fetch_track_express_valid && fetch_track_express_ready)) begin
        sqe_rec_t r;
        if (fetch_track_sqe_ready && fetch_track_express_ready) fail("two SQEs taken in a cycle");
        r.msg = fetch_track_express_ready ? express_pend.pop_front() : sqe_pend.pop_front();
        r.accept_cycle = cycle;
        r.accept_time = $time;
        sqe_total[r.msg.func]++;
        if (r.msg.sqid < NUM_FUNC) sqe_admin_total[r.msg.func]++;
        if (r.msg.gen == life_fn_gen[r.msg.func]) begin
          if (hold_sqdel && r.msg.sqid == QID_W'(sqdel_sqid)) sqdel_exp.push_back(r);
          else if (is_hw_admin(r.msg)) qc_exp.push_back(r);
          else be_exp.push_back(r);
        end
      end
      // As the arbiter does, an admin SQE waits for a free admin slot of its function
      if (!fetch_track_sqe_valid || fetch_track_sqe_ready) begin
        if (sqe_pend.size() != 0 && ($urandom_range(99) < ready_pct) &&
            !((sqe_pend[0].sqid < NUM_FUNC) &&
              (sqe_admin_total[sqe_pend[0].func] - credit_admin_total[sqe_pend[0].func] >=
               TAG_ADMIN_PER_FUNC))) begin
          fetch_track_sqe_valid <= 1'b1;
          fetch_track_sqe <= sqe_pend[0];
        end else begin
          fetch_track_sqe_valid <= 1'b0;
        end
      end
      if (!fetch_track_express_valid || fetch_track_express_ready) begin
        if (express_pend.size() != 0 && ($urandom_range(99) < ready_pct)) begin
          fetch_track_express_valid <= 1'b1;
          fetch_track_express <= express_pend[0];
        end else begin
          fetch_track_express_valid <= 1'b0;
        end
      end
    end
  end

  bit hold_sqdel;
  int unsigned sqdel_sqid;

  // New tag seen on an output
  task automatic open_tag(input int unsigned tag, input sqe_rec_t r, input bit to_qctx);
    if (tags[tag].live) begin
      // Reuse is legal only for entries retired without a CQE
      if (tags[tag].msg.gen == life_fn_gen[tags[tag].msg.func] && !tags[tag].sq_deleted) begin
        fail($sformatf("tag %0d reused while live", tag));
      end
      if (tags[tag].dma_out != 0)
        fail($sformatf("tag %0d reused with a transfer outstanding", tag));
    end
    tags[tag] = '{default: 0};
    tags[tag].live = 1;
    tags[tag].msg = r.msg;
    tags[tag].to_qctx = to_qctx;
    tags[tag].is_aer = (r.msg.sqid < NUM_FUNC) && (r.msg.sqe[7:0] == OPC_ASYNC_EVENT);
    tags[tag].n_xfer = tags[tag].is_aer ? 0 : $urandom_range(xfer_max);
    tags[tag].early = ($urandom_range(99) < early_pct);
    tags[tag].be_status = ($urandom_range(99) < 10) ? ST_INVALID_FIELD : ST_SUCCESS;
    tags[tag].dw0 = $urandom();
    tags[tag].dw1 = $urandom();
    tags[tag].ready_at = cycle + $urandom_range(be_delay_max);
    tags[tag].held = hold_func1 && (r.msg.func == 1) && ($urandom_range(1) == 0);
    if (tags[tag].is_aer) tags[tag].ready_at = cycle + 50 + $urandom_range(100);
    tags[tag].sq_deleted = hold_sqdel && (r.msg.sqid == QID_W'(sqdel_sqid));
    for (int i = 0; i + 1 < early_return.size(); i += 2) begin
      if (early_return[i] == tag) begin
        if (!tags[tag].is_aer || early_return[i+1] != r.msg.cqid) fail("slot return fields");
        tags[tag].slot_returned = 1;
        early_return.delete(i);
        early_return.delete(i);
        break;
      end
    end
  endtask

  // Back-end command port
  always @(posedge clk) begin
    if (rst_n) begin
      be_cmd_ready <= !be_stall && ($urandom_range(99) < ready_pct);
      if (be_cmd_valid && be_cmd_ready) begin
        int unsigned tag;
        tag = be_cmd.tag;
        unique case (be_cmd.kind)
          BE_COMMAND: begin
            sqe_rec_t r;
            int k;
            commands_seen++;
            if (be_quiet) begin
              if (batch_count == 0) batch_first = cycle;
              batch_count++;
            end
            if (commands_seen == 1) first_cmd_cycle = cycle;
            last_cmd_cycle = cycle;
            // An express command may pass the others, which keep their order
            k = -1;
            foreach (be_exp[i]) begin
              if (k < 0 && be_exp[i].msg.sqe == be_cmd.sqe) k = i;
            end
            if (k < 0) begin
              fail("COMMAND without an SQE");
            end else begin
              r = be_exp[k];
              be_exp.delete(k);
              if (r.msg.express) begin
                express_seen++;
                if (k > 0) express_overtakes++;
                express_passed = k;
              end else begin
                for (int i = 0; i < k; i++) begin
                  if (!be_exp[i].msg.express) fail($sformatf("COMMAND passed an earlier SQE, tag %0d", tag));
                end
              end
              if (int'(($time - r.accept_time) / 10) > dispatch_lat_max) begin
                dispatch_lat_max = int'(($time - r.accept_time) / 10);
              end
              if (be_cmd.sqe != r.msg.sqe || be_cmd.func != r.msg.func ||
                  be_cmd.sqid != r.msg.host_sqid || tag >= NUM_TAG) begin
                fail($sformatf("COMMAND fields or order, tag %0d", tag));
              end
              open_tag(tag, r, 0);
            end
          end
          BE_XFER_DONE: begin
            if (!tags[tag].xfer_wait) fail($sformatf("XFER_DONE for tag %0d without an XFER", tag));
            tags[tag].xfer_wait = 0;
            tags[tag].ready_at  = cycle + $urandom_range(be_delay_max);
          end
          BE_ABORT: begin
            abort_seen.push_back(be_cmd);
            for (int t = 0; t < NUM_TAG; t++) begin
              if (tags[t].live && !tags[t].to_qctx && tags[t].msg.func == be_cmd.func &&
                  (!be_cmd.abort_sq || tags[t].msg.host_sqid == be_cmd.sqid)) begin
                tags[t].be_aborted = 1;
              end
            end
            ack_due.push_back(cycle + 20 + $urandom_range(40));
            ack_seq.push_back(be_cmd.seq);
          end
          default: fail("unknown be_cmd kind");
        endcase
      end
    end
  end

  be_cmd_t abort_seen[$];
  int unsigned ack_due[$];
  logic [ABORT_SEQ_W-1:0] ack_seq[$];

  // Back-end response port
  int unsigned rsp_tag;
  always @(posedge clk) begin
    if (rst_n) begin
      if (be_rsp_valid && be_rsp_ready) begin
        unique case (be_rsp.kind)
          BE_XFER: begin
            tags[rsp_tag].xfer_wait = 1;
            tags[rsp_tag].next_xfer++;
          end
          BE_COMPLETE: begin
            tags[rsp_tag].complete_taken = 1;
            tags[rsp_tag].trigger_cycle  = cycle;
          end
          default: ;
        endcase
      end
      if (!be_rsp_valid || be_rsp_ready) begin
        int cand[$];
        cand.delete();
        be_rsp_valid <= 1'b0;
        if (ack_due.size() != 0 && ack_due[0] <= cycle) begin
          be_rsp_t m;
          m = '0;
          m.kind = BE_ABORT_ACK;
          m.seq = ack_seq.pop_front();
          void'(ack_due.pop_front());
          be_rsp_valid <= 1'b1;
          be_rsp <= m;
        end else if (!be_quiet && ($urandom_range(99) < ready_pct)) begin
          for (int t = 0; t < NUM_TAG; t++) begin
            if (tags[t].live && !tags[t].to_qctx && !tags[t].be_aborted && !tags[t].held &&
                !tags[t].complete_sent && tags[t].ready_at <= cycle &&
                (!tags[t].xfer_wait || (tags[t].early && tags[t].next_xfer == tags[t].n_xfer))) begin
              cand.push_back(t);
            end
          end
          if (cand.size() != 0) begin
            be_rsp_t m;
            int unsigned t;
            t = cand[$urandom_range(cand.size()-1)];
            m = '0;
            m.tag = TAG_W'(t);
            if (tags[t].next_xfer < tags[t].n_xfer) begin
              m.kind = BE_XFER;
              m.to_ctrl = tags[t].msg.sqe[8];
              m.offset = 32'(tags[t].next_xfer * 4096);
              m.length = XFER_LEN_W'(4096);
              m.total = 32'(tags[t].n_xfer * 4096);
              m.buf_addr = AXI_ADDR_W'(t * 65536 + tags[t].next_xfer * 4096);
            end else begin
              m.kind = BE_COMPLETE;
              m.status = tags[t].be_status;
              m.dw0 = tags[t].dw0;
              m.dw1 = tags[t].dw1;
              tags[t].complete_sent = 1;
            end
            rsp_tag = t;

            be_rsp_valid <= 1'b1;
            be_rsp <= m;
          end
        end
      end
    end
  end

  // DMA engine model
  typedef struct {
    int unsigned tag;
    int unsigned due;
    logic [STATUS_W-1:0] status;
  } dma_job_t;
  dma_job_t dma_jobs[$];

  always @(posedge clk) begin
    if (rst_n) begin
      track_dma_xfer_ready <= ($urandom_range(99) < ready_pct);
      if (track_dma_xfer_valid && track_dma_xfer_ready) begin
        dma_job_t j;
        int unsigned t;
        t = track_dma_xfer.tag;
        if (!tags[t].live || track_dma_xfer.func != tags[t].msg.func ||
            track_dma_xfer.gen != tags[t].msg.gen ||
            track_dma_xfer.prp1 != tags[t].msg.sqe[24*8+:64] ||
            track_dma_xfer.prp2 != tags[t].msg.sqe[32*8+:64] ||
            track_dma_xfer.length != XFER_LEN_W'(4096) ||
            track_dma_xfer.offset != 32'((tags[t].next_xfer - 1) * 4096)) begin
          fail($sformatf(
               "XFER request fields for tag %0d: live %0d func %0d/%0d gen %0d/%0d prp1 %0d prp2 %0d len %0d off %0d next %0d",
               t,
               tags[t].live,
               track_dma_xfer.func,
               tags[t].msg.func,
               track_dma_xfer.gen,
               tags[t].msg.gen,
               track_dma_xfer.prp1 == tags[t].msg.sqe[24*8+:64],
               track_dma_xfer.prp2 == tags[t].msg.sqe[32*8+:64],
               track_dma_xfer.length,
               track_dma_xfer.offset,
               tags[t].next_xfer
               ));
        end
        tags[t].dma_out++;
        if (tags[t].dma_out > 1) fail("two transfers outstanding on one tag");
        j.tag = t;
        j.due = cycle + 2 + $urandom_range(dma_delay_max);
        j.status = ($urandom_range(99) < err_pct) ?
            (($urandom_range(1) == 0) ? ST_DATA_XFER_ERROR : ST_INVALID_PRP_OFFSET) : ST_SUCCESS;
        dma_jobs.push_back(j);
      end
      if (track_dma_abort_valid) begin
        foreach (dma_jobs[i]) begin
          if (dma_jobs[i].tag == track_dma_abort_tag) begin
            dma_jobs[i].due = cycle + 3;
            dma_jobs[i].status = ST_ABORT_REQUESTED;
          end
        end
      end
      if (dma_track_done_valid && dma_track_done_ready) begin
        int unsigned t;
        t = dma_track_done.tag;
        tags[t].dma_out--;
        tags[t].dma_done++;
        tags[t].trigger_cycle = cycle;
        if (dma_track_done.status != ST_SUCCESS && !tags[t].err) begin
          tags[t].err = 1;
          tags[t].first_err = dma_track_done.status;
        end
      end
      if (!dma_track_done_valid || dma_track_done_ready) begin
        int k;
        k = -1;
        foreach (dma_jobs[i]) begin
          if (k < 0 && dma_jobs[i].due <= cycle && !dma_hold) k = i;
        end
        if (k >= 0) begin
          dma_track_done_valid <= 1'b1;
          dma_track_done.tag <= TAG_W'(dma_jobs[k].tag);
          dma_track_done.status <= dma_jobs[k].status;
          dma_jobs.delete(k);
        end else begin
          dma_track_done_valid <= 1'b0;
        end
      end
    end
  end

  // Completion engine model, frees each tag a little after its CQE
  typedef struct {
    int unsigned tag;
    int unsigned due;
  } free_job_t;
  free_job_t free_jobs[$];

  // Room in the completion engine: a function holds one of room_cap places from its CQE until
  // the tag is freed, and room counts the free places, saturating at 7. Frees of a function in
  // room_hold wait, as the slots of a CQ page that misses in the translation cache do.
  int unsigned room_cap;
  int unsigned room_used[NUM_FUNC];
  bit [NUM_FUNC-1:0] room_hold;
  free_job_t held_frees[$];
  bit room_watch;
  int unsigned room_lat_max;
  int unsigned room_other_cqes;
  int unsigned room_parked;
  always @(posedge clk) if (rst_n && dut.want_cqe && !dut.cqe_room) room_parked++;

  // Function 0's CQEs in a burst: the longest time from COMPLETE to the CQE, and the most cycles
  // in one stretch in which one of its CQEs was ready while the completion engine had room
  bit burst_watch;
  int unsigned burst_lat_max;
  int unsigned burst_idle;
  int unsigned burst_idle_max;
  always @(posedge clk) begin
    if (rst_n && burst_watch) begin
      bit ready_cqe;
      ready_cqe = 0;
      for (int t = 0; t < NUM_TAG; t++) begin
        if (tags[t].live && !tags[t].to_qctx && tags[t].msg.func == 0 && tags[t].complete_taken &&
            !tags[t].cqe_seen && tags[t].dma_out == 0 && cycle > tags[t].trigger_cycle + 2) begin
          ready_cqe = 1;
        end
      end
      // Frees take the entry pipeline ahead of everything, so their cycles are not counted
      if (ready_cqe && cpl_track_room[0] != 0 && !track_cpl_cqe_valid) begin
        if (!cpl_track_free_valid) burst_idle++;
      end else begin
        burst_idle = 0;
      end
      if (burst_idle > burst_idle_max) burst_idle_max = burst_idle;
    end
  end

  // Sweep laps and the lap in which each abort scope was acknowledged and retired
  int unsigned laps;
  always @(posedge clk) if (rst_n && dut.lap_end) laps++;
  int unsigned ack_lap[$];
  always @(posedge clk) begin
    if (rst_n && be_rsp_valid && be_rsp_ready && be_rsp.kind == BE_ABORT_ACK) ack_lap.push_back(laps);
  end
  int unsigned fn_done_lap[NUM_FUNC];
  int unsigned sq_done_lap;
  always @(posedge clk) begin
    if (rst_n && track_life_abort_done_valid) fn_done_lap[track_life_abort_done_func] = laps;
    if (rst_n && track_qctx_sqabort_done_valid) sq_done_lap = laps;
  end

  // Event completion of function 1 beside a function whose admin CQ is full
  bit aer_watch;
  bit aer_other_seen;
  int unsigned aer_other_lat;

  always @(posedge clk) begin
    cpl_track_free_valid <= 1'b0;
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) room_used[f] = 0;
      held_frees.delete();
    end else begin
      track_cpl_cqe_ready <= ($urandom_range(99) < ready_pct);
      if (track_cpl_cqe_valid && track_cpl_cqe_ready) begin
        int unsigned t;
        free_job_t j;
        logic [STATUS_W-1:0] exp_status;
        t = track_cpl_cqe.tag;
        cqes_seen++;
        if (room_used[track_cpl_cqe.func] >= room_cap)
          fail($sformatf("CQE of function %0d offered with no room", track_cpl_cqe.func));
        room_used[track_cpl_cqe.func]++;
        if (burst_watch && track_cpl_cqe.func == 0 && cycle - tags[t].trigger_cycle > burst_lat_max)
          burst_lat_max = cycle - tags[t].trigger_cycle;
        if (aer_watch && tags[t].is_aer && track_cpl_cqe.func == 1) begin
          aer_other_seen = 1;
          aer_other_lat  = cycle - tags[t].trigger_cycle;
        end
        if (room_watch && !room_hold[track_cpl_cqe.func]) begin
          room_other_cqes++;
          if (cycle - tags[t].trigger_cycle > room_lat_max)
            room_lat_max = cycle - tags[t].trigger_cycle;
        end
        // An SQE of the SQ being deleted completes without ever being dispatched
        if (track_cpl_cqe.status == ST_ABORT_SQ_DELETION && sqdel_exp.size() != 0 &&
            track_cpl_cqe.cid == sqdel_exp[0].msg.sqe[31:16] &&
            track_cpl_cqe.sqid == sqdel_exp[0].msg.sqid) begin
          open_tag(t, sqdel_exp.pop_front(), 0);
          tags[t].be_aborted = 1;
          tags[t].sq_deleted = 1;
        end
        if (!tags[t].live || tags[t].cqe_seen)
          fail($sformatf("CQE for tag %0d not live or twice", t));
        tags[t].cqe_seen = 1;
        if (tags[t].dma_out != 0) fail($sformatf("CQE for tag %0d with a transfer outstanding", t));
        if (track_cpl_cqe.func != tags[t].msg.func || track_cpl_cqe.gen != tags[t].msg.gen ||
            track_cpl_cqe.sqid != tags[t].msg.sqid || track_cpl_cqe.cqid != tags[t].msg.cqid ||
            track_cpl_cqe.host_sqid != tags[t].msg.host_sqid ||
            track_cpl_cqe.cid != tags[t].msg.sqe[31:16]) begin
          fail($sformatf("CQE fields for tag %0d", t));
        end
        if (track_cpl_cqe.gen != life_fn_gen[track_cpl_cqe.func] &&
            tags[t].trigger_cycle > gen_change_cycle[track_cpl_cqe.func]) begin
          fail($sformatf("CQE for stale tag %0d", t));
        end
        if (tags[t].sq_deleted) begin
          if (track_cpl_cqe.status == ST_ABORT_SQ_DELETION) sqdel_cqes++;
          if (track_cpl_cqe.status != ST_ABORT_SQ_DELETION && !tags[t].complete_taken) begin
            fail($sformatf("deleted SQ tag %0d completed with %h", t, track_cpl_cqe.status));
          end
        end else if (tags[t].to_qctx) begin
          if (track_cpl_cqe.status != tags[t].be_status || track_cpl_cqe.dw0 != tags[t].dw0) begin
            fail("queue command CQE status");
          end
        end else begin
          exp_status = tags[t].err ? tags[t].first_err : tags[t].be_status;
          if (!tags[t].complete_taken) fail($sformatf("CQE for tag %0d before its COMPLETE", t));
          if (tags[t].dma_done != tags[t].n_xfer)
            fail($sformatf("CQE for tag %0d before its data", t));
          if (track_cpl_cqe.status != exp_status || track_cpl_cqe.dw0 != tags[t].dw0 ||
              track_cpl_cqe.dw1 != tags[t].dw1) begin
            fail($sformatf("CQE tag %0d status %h expected %h", t, track_cpl_cqe.status, exp_status
                 ));
          end
          if (tags[t].is_aer && !tags[t].slot_given) fail("event request completed without a slot");
        end
        j.tag = t;
        j.due = cycle + 1 + $urandom_range(free_delay_max);
        if (room_hold[track_cpl_cqe.func]) held_frees.push_back(j);
        else free_jobs.push_back(j);
      end
      if (room_hold == '0 && held_frees.size() != 0) begin
        free_job_t j;
        j = held_frees.pop_front();
        j.due = cycle + 1;
        free_jobs.push_back(j);
      end
      if (free_jobs.size() != 0 && free_jobs[0].due <= cycle) begin
        cpl_track_free_valid <= 1'b1;
        cpl_track_free_tag   <= TAG_W'(free_jobs[0].tag);
        tags[free_jobs[0].tag].live = 0;
        room_used[tags[free_jobs[0].tag].msg.func]--;
        void'(free_jobs.pop_front());
      end
    end
    for (int f = 0; f < NUM_FUNC; f++)
    cpl_track_room[f] <= CPL_ROOM_W'((room_cap - room_used[f] > 7) ? 7 : room_cap - room_used[f]);
  end

  // Queue context model
  sqe_rec_t qc_busy[$];
  int unsigned qc_tag[$];
  int unsigned qc_due[$];
  always @(posedge clk) begin
    if (rst_n) begin
      track_qctx_cmd_ready <= ($urandom_range(99) < ready_pct);
      if (track_qctx_cmd_valid && track_qctx_cmd_ready) begin
        sqe_rec_t r;
        int unsigned t;
        t = track_qctx_cmd.tag;
        if (qc_exp.size() == 0) begin
          fail("queue command without an SQE");
        end else begin
          r = qc_exp.pop_front();
          if (track_qctx_cmd.sqe != r.msg.sqe || track_qctx_cmd.func != r.msg.func ||
              track_qctx_cmd.gen != r.msg.gen) begin
            fail("queue command fields");
          end
          open_tag(t, r, 1);
          tags[t].be_status = ($urandom_range(1) == 0) ? ST_SUCCESS : ST_INVALID_QID;
          qc_tag.push_back(t);
          qc_due.push_back(cycle + 5 + $urandom_range(30));
        end
      end
      if (qctx_track_rsp_valid && qctx_track_rsp_ready) begin
        tags[qctx_track_rsp.tag].complete_taken = 1;
        tags[qctx_track_rsp.tag].trigger_cycle  = cycle;
      end
      if (!qctx_track_rsp_valid || qctx_track_rsp_ready) begin
        qctx_track_rsp_valid <= 1'b0;
        if (qc_tag.size() != 0 && qc_due[0] <= cycle) begin
          qctx_track_rsp_valid <= 1'b1;
          qctx_track_rsp.tag <= TAG_W'(qc_tag[0]);
          qctx_track_rsp.status <= tags[qc_tag[0]].be_status;
          qctx_track_rsp.dw0 <= tags[qc_tag[0]].dw0;
          void'(qc_tag.pop_front());
          void'(qc_due.pop_front());
        end
      end
    end
  end

  // Arbiter model: credits and CQ slots
  int unsigned grant_tag[$];
  int unsigned grant_due[$];
  always @(posedge clk) begin
    arb_track_slot_grant_valid <= 1'b0;
    if (rst_n) begin
      track_arb_slot_ready <= ($urandom_range(99) < ready_pct);
      if (track_arb_credit_valid) begin
        if (track_arb_credit.count != 1) fail("credit count");
        credit_total[track_arb_credit.func]++;
        if (track_arb_credit.admin) begin
          credit_admin_total[track_arb_credit.func]++;
          if (credit_admin_total[track_arb_credit.func] > sqe_admin_total[track_arb_credit.func])
            fail("admin credit released ahead of its SQE");
        end
      end
      if (track_arb_slot_valid && track_arb_slot_ready) begin
        int unsigned t;
        t = track_arb_slot.tag;
        if (!track_arb_slot.reserve) begin
          // The return can overtake the COMMAND, so it is checked when the COMMAND arrives
          if (tags[t].live && tags[t].is_aer && !tags[t].slot_returned && !tags[t].cqe_seen) begin
            if (track_arb_slot.cqid != tags[t].msg.cqid) fail("slot return fields");
            tags[t].slot_returned = 1;
          end else begin
            early_return.push_back(t);
            early_return.push_back(track_arb_slot.cqid);
          end
        end else begin
          if (!tags[t].is_aer || track_arb_slot.cqid != tags[t].msg.cqid)
            fail("slot request fields");
          if (!tags[t].complete_taken || tags[t].slot_requested) fail("slot request out of turn");
          tags[t].slot_requested = 1;
          grant_tag.push_back(t);
          grant_due.push_back(cycle + grant_delay);
        end
      end
      // Grants of a function whose admin CQ is held full wait, and the others pass them
      begin
        int k;
        k = -1;
        foreach (grant_tag[i]) begin
          if (k < 0 && grant_due[i] <= cycle && !slot_hold[tags[grant_tag[i]].msg.func]) k = i;
        end
        if (k >= 0) begin
          arb_track_slot_grant_valid <= 1'b1;
          arb_track_slot_grant_tag   <= TAG_W'(grant_tag[k]);
          tags[grant_tag[k]].slot_given = 1;
          grant_tag.delete(k);
          grant_due.delete(k);
        end
      end
    end
  end

  // I/O entries per function as the bench counts them, checked against the light flag every
  // cycle. An I/O SQE counts from the second cycle after its handshake, which is when the flag
  // first shows it, and its entry leaves with the credit release. A stale SQE is released in that
  // same cycle, so it never shows. Admin commands do not count.
  localparam int unsigned LIGHT_LAG = 2;
  int light_count[NUM_FUNC];
  bit [LIGHT_LAG-1:0] light_pipe_valid;
  int unsigned light_pipe_func[LIGHT_LAG];
  logic [NUM_FUNC-1:0] light_last;
  int unsigned light_tick;
  int unsigned light_change_tick[NUM_FUNC];
  int unsigned light_heavy_cycles[NUM_FUNC];
  int unsigned light_rises[NUM_FUNC];
  int unsigned light_falls[NUM_FUNC];
  int unsigned light_peak[NUM_FUNC];
  int unsigned light_near;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) light_count[f] = 0;
      light_pipe_valid = '0;
      light_last = '1;
    end else begin
      light_tick++;

      // Allocations due now, then frees
      if (light_pipe_valid[LIGHT_LAG-1]) light_count[light_pipe_func[LIGHT_LAG-1]]++;
      if (track_arb_credit_valid && !track_arb_credit.admin) light_count[track_arb_credit.func]--;

      // Flag against the count
      for (int f = 0; f < NUM_FUNC; f++) begin
        bit expected;
        expected = (light_count[f] <= 1);
        if (light_count[f] < 0)
          fail($sformatf("function %0d released more entries than it took", f));
        if (track_dma_fn_light[f] !== expected) begin
          fail($sformatf("function %0d light flag %b with %0d entries", f, track_dma_fn_light[f],
                         light_count[f]));
        end
        if (light_count[f] > int'(light_peak[f])) light_peak[f] = light_count[f];
        if (!track_dma_fn_light[f]) light_heavy_cycles[f]++;
        if (track_dma_fn_light[f] != light_last[f]) begin
          if (track_dma_fn_light[f]) light_rises[f]++;
          else light_falls[f]++;
          for (int g = 0; g < NUM_FUNC; g++) begin
            if (g != f && light_change_tick[g] != 0 && light_tick - light_change_tick[g] <= 2)
              light_near++;
          end
          light_change_tick[f] = light_tick;
        end
      end
      light_last = track_dma_fn_light;

      // New SQE at the fetch port
      for (int i = LIGHT_LAG - 1; i > 0; i--) begin
        light_pipe_valid[i] = light_pipe_valid[i-1];
        light_pipe_func[i]  = light_pipe_func[i-1];
      end
      light_pipe_valid[0] = 1'b0;
      if (fetch_track_sqe_valid && fetch_track_sqe_ready) begin
        light_pipe_valid[0] = (fetch_track_sqe.sqid >= NUM_FUNC);
        light_pipe_func[0]  = fetch_track_sqe.func;
      end else if (fetch_track_express_valid && fetch_track_express_ready) begin
        light_pipe_valid[0] = (fetch_track_express.sqid >= NUM_FUNC);
        light_pipe_func[0]  = fetch_track_express.func;
      end
    end
  end

  task automatic expect_light(input int unsigned func, input int entries);
    if (light_count[func] != entries || track_dma_fn_light[func] !== (entries <= 1)) begin
      fail($sformatf("function %0d has %0d entries and light %b, expected %0d entries", func,
                     light_count[func], track_dma_fn_light[func], entries));
    end
  endtask

  task automatic wait_entries(input int unsigned func, input int entries);
    int unsigned start;
    start = cycle;
    while (light_count[func] != entries && cycle - start < 5000) @(posedge clk);
    repeat (3) @(posedge clk);
    expect_light(func, entries);
  endtask

  task automatic wait_commands(input int unsigned total);
    int unsigned start;
    start = cycle;
    while (commands_seen < total && cycle - start < 5000) @(posedge clk);
    if (commands_seen != total) fail($sformatf("%0d COMMANDs, expected %0d", commands_seen, total));
    repeat (3) @(posedge clk);
  endtask

  // Firmware events and done pulses
  always @(posedge clk) begin
    if (rst_n) begin
      track_fw_event_ready <= ($urandom_range(99) < ready_pct);
      if (track_fw_event_valid && track_fw_event_ready) begin
        int unsigned t;
        t = track_fw_event.info;
        events_seen++;
        if (track_fw_event.code != EV_TIMEOUT || t >= NUM_TAG || !tags[t].live ||
            track_fw_event.func != tags[t].msg.func) begin
          fail("timeout event fields");
        end else begin
          if (tags[t].timeout_seen) fail($sformatf("tag %0d timed out twice", t));
          if (fw_fn_cfg[tags[t].msg.func].cmd_timeout == 0) fail("timeout on a function with none");
          if (!tags[t].held) fail($sformatf("timeout on tag %0d that was not held", t));
          tags[t].timeout_seen = 1;
        end
      end
      if (track_life_abort_done_valid) abort_done_seen[track_life_abort_done_func]++;
      if (track_qctx_sqabort_done_valid) sqabort_done_seen++;
    end
  end

  int unsigned trace_tag;
  initial if (!$value$plusargs("trace=%d", trace_tag)) trace_tag = 9999;
  always @(posedge clk) begin
    if (be_cmd_valid && be_cmd_ready && be_cmd.tag == trace_tag)
      $display("[%0d] be_cmd kind %0d status %h", cycle, be_cmd.kind, be_cmd.status);
    if (be_rsp_valid && be_rsp_ready && be_rsp.tag == trace_tag)
      $display("[%0d] be_rsp kind %0d off %0d", cycle, be_rsp.kind, be_rsp.offset);
    if (track_dma_xfer_valid && track_dma_xfer_ready && track_dma_xfer.tag == trace_tag)
      $display("[%0d] dma xfer off %0d", cycle, track_dma_xfer.offset);
    if (dma_track_done_valid && dma_track_done_ready && dma_track_done.tag == trace_tag)
      $display("[%0d] dma done %h", cycle, dma_track_done.status);
  end
  always @(posedge clk) begin
    if (rst_n) cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: %s: watchdog", test_name);
      $fatal(1);
    end
  end

  // Traffic helpers
  task automatic push_io(input int unsigned n, input int unsigned func_mask);
    for (int i = 0; i < n; i++) begin
      int unsigned f;
      f = $urandom_range(NUM_FUNC - 1);
      while (!func_mask[f]) f = $urandom_range(NUM_FUNC - 1);
      while (sqe_pend.size() > 8) @(posedge clk);
      sqe_pend.push_back(make_sqe(f, $urandom_range(4, 1), 8'h02));
      sqe_pend[$].express = ($urandom_range(99) < express_pct);
      if (express_stream && sqe_pend[$].express) express_pend.push_back(sqe_pend.pop_back());
    end
  endtask

  function automatic int unsigned live_count();
    int unsigned n;
    n = 0;
    for (int t = 0; t < NUM_TAG; t++) if (tags[t].live) n++;
    return n;
  endfunction

  task automatic drain(input int unsigned limit);
    int unsigned start;
    start = cycle;
    while ((sqe_pend.size() != 0 || express_pend.size() != 0 || track_fn_busy != '0) &&
           cycle - start < limit)
      @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic express_traffic(input bit on_stream);
    ready_pct = 60;
    xfer_max = 2;
    express_pct = 20;
    express_stream = on_stream;
    fork
      push_io(1200, 4'b1111);
      begin
        repeat (60) begin
          repeat ($urandom_range(300, 50)) @(posedge clk);
          be_stall = 1;
          repeat ($urandom_range(40, 5)) @(posedge clk);
          be_stall = 0;
        end
      end
    join
    drain(100000);
    $display("track: %0d express COMMANDs, %0d passed queued ones", express_seen,
             express_overtakes);
    if (express_overtakes < 10) fail("express commands seldom passed the queue");
  endtask

  task automatic check_end();
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (credit_total[f] != sqe_total[f]) begin
        fail($sformatf("function %0d credits %0d for %0d SQEs", f, credit_total[f], sqe_total[f]));
      end
      if (credit_admin_total[f] != sqe_admin_total[f]) begin
        fail($sformatf("function %0d admin credits %0d for %0d admin SQEs", f,
                       credit_admin_total[f], sqe_admin_total[f]));
      end
    end
    if (track_fn_busy != '0) begin
      fail($sformatf("busy %b at the end", track_fn_busy));
      $display(
          "src_req %b beq %0d cqeq %0d dmaq %0d slotq %0d qcq %0d done_v %0d rsp_v %0d sweep_v %0d abort_v %0d grant_v %0d",
          dut.src_req, dut.beq_count, dut.cqeq_count, dut.dmaq_count, dut.slotq_count,
          dut.qcq_count, dma_track_done_valid, be_rsp_valid, dut.sweep_valid, dut.abort_msg_valid,
          dut.grant_pop_valid);
      $display("be_rsp kind %0d tag %0d ready %0d; dma jobs %0d first tag %0d due %0d",
               be_rsp.kind, be_rsp.tag, be_rsp_ready, dma_jobs.size(),
               dma_jobs.size() ? dma_jobs[0].tag : 0, dma_jobs.size() ? dma_jobs[0].due : 0);
      for (int t = 0; t < NUM_TAG; t++) begin
        if (tags[t].live && tags[t].msg.gen == life_fn_gen[tags[t].msg.func]) begin
          $display("tag %0d func %0d aborted %0d cs %0d ct %0d nx %0d/%0d out %0d cqe %0d", t,
                   tags[t].msg.func, tags[t].be_aborted, tags[t].complete_sent,
                   tags[t].complete_taken, tags[t].next_xfer, tags[t].n_xfer, tags[t].dma_out,
                   tags[t].cqe_seen);
        end
      end
    end
    if (be_exp.size() != 0 || qc_exp.size() != 0) fail("SQEs never dispatched");
    if (dma_jobs.size() != 0) fail("transfers still at the DMA");
    if (early_return.size() != 0) fail("slot return for a command never seen");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "track_dispatch";
    begin
      string seed_text;
      seed = 1;
      if ($value$plusargs("seed=%s", seed_text)) begin
        seed = 17;
        foreach (seed_text[i]) seed = seed * 31 + seed_text[i];
      end
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    ready_pct = 85;
    be_delay_max = 30;
    dma_delay_max = 40;
    xfer_max = 3;
    err_pct = 10;
    early_pct = 50;
    grant_delay = 60;
    free_delay_max = 20;
    slot_hold = '0;
    hold_func1 = 0;
    hold_sqdel = 0;
    room_cap = 64;
    room_hold = '0;
    room_watch = 0;
    room_lat_max = 0;
    room_other_cqes = 0;
    room_parked = 0;
    for (int f = 0; f < NUM_FUNC; f++) cpl_track_room[f] = '1;
    be_quiet = 0;
    be_stall = 0;
    dma_hold = 0;
    express_pct = 0;
    express_seen = 0;
    express_overtakes = 0;
    batch_count = 0;
    rst_n = 1'b0;
    fetch_track_sqe_valid = 1'b0;
    fetch_track_sqe = '0;
    fetch_track_express_valid = 1'b0;
    fetch_track_express = '0;
    express_stream = 0;
    be_cmd_ready = 1'b0;
    be_rsp_valid = 1'b0;
    be_rsp = '0;
    track_qctx_cmd_ready = 1'b0;
    qctx_track_rsp_valid = 1'b0;
    qctx_track_rsp = '0;
    track_dma_xfer_ready = 1'b0;
    dma_track_done_valid = 1'b0;
    dma_track_done = '0;
    track_cpl_cqe_ready = 1'b0;
    cpl_track_free_valid = 1'b0;
    cpl_track_free_tag = '0;
    track_arb_slot_ready = 1'b0;
    arb_track_slot_grant_valid = 1'b0;
    arb_track_slot_grant_tag = '0;
    life_track_abort_valid = 1'b0;
    life_track_abort_func = '0;
    qctx_track_sqabort_valid = 1'b0;
    qctx_track_sqabort_sqid = '0;
    track_fw_event_ready = 1'b0;
    fw_glb_cfg = '0;
    fw_glb_cfg.timeout_unit = 10'd100;
    for (int f = 0; f < NUM_FUNC; f++) begin
      life_fn_gen[f] = GEN_W'(f + 10);
      life_fn_state[f] = FN_RUN;
      fw_fn_cfg[f] = '0;
      fw_fn_cfg[f].pool_base = 10'(f * 4);
      fw_fn_cfg[f].pool_count = 11'd4;
      gen_change_cycle[f] = 0;
    end
    for (int t = 0; t < NUM_TAG; t++) tags[t] = '{default: 0};
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // Nothing is taken before the free list is filled
    fork
      begin
        sqe_pend.push_back(make_sqe(0, 1, 8'h02));
        repeat (NUM_TAG - 2) begin
          @(posedge clk);
          if (fetch_track_sqe_ready) fail("SQE taken before the free list was ready");
        end
      end
    join

    case (test_name)
      "track_dispatch": begin
        // Back end always ready, one COMMAND per cycle
        ready_pct = 100;
        xfer_max  = 0;
        drain(2000);
        // The back end holds its responses until the whole batch is out
        be_quiet = 1;
        for (int i = 0; i < 200; i++) sqe_pend.push_back(make_sqe(i % NUM_FUNC, 1 + i % 4, 8'h02));
        while (batch_count < 200 && cycle < WATCHDOG - 1000) @(posedge clk);
        if (last_cmd_cycle - batch_first > 199 + 2) begin
          fail($sformatf("200 COMMANDs took %0d cycles", last_cmd_cycle - batch_first + 1));
        end
        $display("track: SQE accepted to COMMAND taken, at most %0d cycles", dispatch_lat_max);
        if (dispatch_lat_max > 6) fail("dispatch took longer than six cycles");
        be_quiet  = 0;
        ready_pct = 70;
        drain(20000);
        if (commands_seen != 201) fail($sformatf("%0d COMMANDs", commands_seen));
      end
      "track_express": begin
        // Stall the back end behind a queued backlog, then send one express command
        ready_pct = 100;
        xfer_max  = 0;
        drain(2000);
        be_stall = 1;
        for (int i = 0; i < 3; i++) sqe_pend.push_back(make_sqe(1 + i % 3, 1 + i, 8'h02));
        while ((sqe_pend.size() != 0 || fetch_track_sqe_valid) && cycle < WATCHDOG - 1000) begin
          @(posedge clk);
        end
        repeat (10) @(posedge clk);
        if (dut.beq_count != 3) fail($sformatf("backlog of %0d, expected 3", dut.beq_count));
        begin
          int unsigned seen_before;
          seen_before = commands_seen;
          sqe_pend.push_back(make_sqe(0, 1, 8'h02));
          sqe_pend[0].express = 1'b1;
          repeat (10) @(posedge clk);
          if (fetch_track_sqe_valid) fail("express SQE not taken while the back end stalls");
          // The head already shown to the back end stays, and the express command goes next
          be_stall = 0;
          while (commands_seen < seen_before + 2 && cycle < WATCHDOG - 1000) @(posedge clk);
          if (express_seen != 1 || express_passed != 2) begin
            fail($sformatf("express COMMAND not second after the stall (%0d seen, passed %0d)",
                           express_seen, express_passed));
          end
        end
        drain(5000);
        if (commands_seen != 5) fail($sformatf("%0d COMMANDs", commands_seen));
        // Random traffic with express commands, transfers, errors and stalls
        express_traffic(1'b0);
      end
      "track_express_stream": begin
        // A normal SQE waits at the fetch port behind a full backlog while the back end stalls.
        // An express SQE on its own stream must still be taken and go out second.
        int unsigned base;
        int unsigned queued;
        ready_pct = 100;
        xfer_max  = 0;
        drain(2000);
        base = commands_seen;
        be_stall = 1;
        for (int i = 0; i < 6; i++) sqe_pend.push_back(make_sqe(1 + i % 3, 1 + i % 4, 8'h02));
        repeat (40) @(posedge clk);
        queued = 6 - sqe_pend.size();
        if (dut.beq_count != queued) fail($sformatf("backlog of %0d, expected %0d", dut.beq_count,
                                                      queued));
        if (!fetch_track_sqe_valid || queued < 3 || queued > 5) fail("no normal SQE waiting");
        express_pend.push_back(make_sqe(0, 1, 8'h02));
        express_pend[0].express = 1'b1;
        repeat (10) @(posedge clk);
        if (express_pend.size() != 0 || fetch_track_express_valid)
          fail("express SQE not taken while a normal one waits");
        if (!fetch_track_sqe_valid) fail("normal SQE taken past the full backlog");
        be_stall = 0;
        while (commands_seen < base + 2 && cycle < WATCHDOG - 1000) @(posedge clk);
        if (express_seen != 1 || express_passed != queued - 1) begin
          fail($sformatf("express COMMAND not second after the stall (%0d seen, passed %0d)",
                         express_seen, express_passed));
        end
        drain(5000);
        if (commands_seen != base + 7) fail($sformatf("%0d COMMANDs", commands_seen - base));
        // Random traffic with express commands on their stream, transfers, errors and stalls
        express_traffic(1'b1);
      end
      "track_admin_slots": begin
        // Every I/O slot is held by a command the back end keeps: each function's reserved
        // entries and the whole shared pool. Each function then sends TAG_ADMIN_PER_FUNC admin
        // commands, half of them event requests, and every one must still find a tag and reach
        // the back end, which leaves the free list exactly empty.
        int unsigned pool;
        int unsigned io_total;
        int unsigned admin_start;
        pool = NUM_TAG - (TAG_RSV_PER_FUNC + TAG_ADMIN_PER_FUNC) * NUM_FUNC;
        io_total = TAG_RSV_PER_FUNC * NUM_FUNC + pool;
        ready_pct = 100;
        xfer_max = 0;
        be_quiet = 1;
        for (int i = 0; i < io_total; i++) begin
          int unsigned f;
          f = (i < TAG_RSV_PER_FUNC * NUM_FUNC) ? i % NUM_FUNC : 0;
          while (sqe_pend.size() > 8) @(posedge clk);
          sqe_pend.push_back(make_sqe(f, 1 + i % 4, 8'h02));
        end
        while (commands_seen < io_total && cycle < WATCHDOG - 5000) @(posedge clk);
        if (commands_seen != io_total) fail($sformatf("%0d of %0d I/O COMMANDs", commands_seen,
                                                      io_total));
        admin_start = cycle;
        for (int k = 0; k < TAG_ADMIN_PER_FUNC; k++) begin
          for (int f = 0; f < NUM_FUNC; f++) begin
            sqe_pend.push_back(make_sqe(f, 0, (k % 2 == 0) ? OPC_ASYNC_EVENT : 8'h06));
          end
        end
        while (commands_seen < io_total + TAG_ADMIN_PER_FUNC * NUM_FUNC &&
               cycle - admin_start < 2000) begin
          @(posedge clk);
        end
        $display("track: %0d admin COMMANDs in %0d cycles with every I/O slot held",
                 commands_seen - io_total, cycle - admin_start);
        if (commands_seen != io_total + TAG_ADMIN_PER_FUNC * NUM_FUNC) begin
          fail($sformatf("%0d of %0d admin COMMANDs", commands_seen - io_total,
                         TAG_ADMIN_PER_FUNC * NUM_FUNC));
        end
        repeat (10) @(posedge clk);
        if (dut.free_head_valid) fail("a tag is left free with every slot in use");
        be_quiet = 0;
        drain(100000);
        for (int f = 0; f < NUM_FUNC; f++) begin
          if (credit_admin_total[f] != TAG_ADMIN_PER_FUNC) begin
            fail($sformatf("function %0d released %0d admin slots", f, credit_admin_total[f]));
          end
        end
      end
      "track_express_tag": begin
        // A tag is freed and taken again by an express SQE while the XFER_DONE of its previous
        // command still waits behind another message at the stalled back-end port. The express
        // COMMAND must leave after that XFER_DONE.
        int unsigned first_tag;
        int unsigned xd_cycle;
        int unsigned express_cycle;
        int unsigned base;
        ready_pct = 100;
        be_delay_max = 0;
        xfer_max = 0;
        repeat (200) @(posedge clk);
        drain(2000);
        base = commands_seen;
        be_quiet = 1;
        for (int i = 0; i < NUM_TAG - 2; i++) begin
          while (sqe_pend.size() > 8) @(posedge clk);
          sqe_pend.push_back(make_sqe(1 + i % 3, 1 + i % 4, 8'h02));
        end
        while (commands_seen < base + NUM_TAG - 2 && cycle < WATCHDOG - 5000) @(posedge clk);
        for (int t = 0; t < NUM_TAG; t++) if (tags[t].live) tags[t].held = 1;
        dma_hold = 1;
        sqe_pend.push_back(make_sqe(0, 1, 8'h02));
        while (commands_seen < base + NUM_TAG - 1 && cycle < WATCHDOG - 5000) @(posedge clk);
        first_tag = NUM_TAG;
        for (int t = 0; t < NUM_TAG; t++) if (tags[t].live && !tags[t].held) first_tag = t;
        if (first_tag == NUM_TAG) fail("first command not seen");
        tags[first_tag].n_xfer = 1;
        tags[first_tag].early = 1;
        be_quiet = 0;
        while (dma_jobs.size() == 0 && cycle < WATCHDOG - 5000) @(posedge clk);
        be_stall = 1;
        sqe_pend.push_back(make_sqe(3, 2, 8'h02));
        while (!(be_cmd_valid && be_cmd.kind == BE_COMMAND) && cycle < WATCHDOG - 5000) begin
          @(posedge clk);
        end
        dma_hold = 0;
        while (!dut.free_head_valid && cycle < WATCHDOG - 5000) @(posedge clk);
        if (dut.free_head_tag != TAG_W'(first_tag)) begin
          fail($sformatf("tag %0d is free, expected %0d", dut.free_head_tag, first_tag));
          for (int t = 0; t < NUM_TAG; t++) begin
            if (!tags[t].live || !tags[t].held) $display("tag %0d live %0d held %0d", t, tags[t].live, tags[t].held);
          end
        end
        if (dut.beq_count != 2) fail($sformatf("%0d messages queued, expected 2", dut.beq_count));
        sqe_pend.push_back(make_sqe(2, 1, 8'h02));
        sqe_pend[0].express = 1'b1;
        repeat (30) @(posedge clk);
        xd_cycle = 0;
        express_cycle = 0;
        be_stall = 0;
        while (express_cycle == 0 && cycle < WATCHDOG - 5000) begin
          @(posedge clk);
          if (be_cmd_valid && be_cmd_ready && be_cmd.tag == TAG_W'(first_tag)) begin
            if (be_cmd.kind == BE_XFER_DONE) xd_cycle = cycle;
            if (be_cmd.kind == BE_COMMAND) express_cycle = cycle;
          end
        end
        $display("track: XFER_DONE of tag %0d in cycle %0d, its express COMMAND in cycle %0d",
                 first_tag, xd_cycle, express_cycle);
        if (xd_cycle == 0 || express_cycle <= xd_cycle) begin
          fail("express COMMAND passed the XFER_DONE of its tag");
        end
        for (int t = 0; t < NUM_TAG; t++) tags[t].held = 0;
        drain(100000);
      end
      "track_light": begin
        // Each function's light flag follows the I/O entries it holds: one function through 0, 1,
        // 2, 1 and 0 of them with a held admin command beside them, two functions changing in nearby
        // cycles, a function reset freeing entries without CQEs, then sparse random traffic with
        // admin, queue and express commands that keeps every function around one or two entries.
        int unsigned base;
        int unsigned admin_tag;
        int unsigned io_tag;
        int unsigned near_before;
        int unsigned cqes_before;
        ready_pct = 100;
        xfer_max = 0;
        drain(2000);
        wait_entries(0, 0);
        if (track_dma_fn_light != '1)
          fail($sformatf("light %b with nothing in flight", track_dma_fn_light));
        for (int f = 0; f < NUM_FUNC; f++) expect_light(f, 0);

        // One function up to two I/O entries and down again. Its admin command is held
        // throughout, so with one I/O entry left it holds two entries and must still be light.
        base = commands_seen;
        be_quiet = 1;
        sqe_pend.push_back(make_sqe(2, 1, 8'h02));
        wait_commands(base + 1);
        expect_light(2, 1);
        sqe_pend.push_back(make_sqe(2, 0, 8'h06));
        wait_commands(base + 2);
        expect_light(2, 1);
        sqe_pend.push_back(make_sqe(2, 1, 8'h02));
        wait_commands(base + 3);
        expect_light(2, 2);
        admin_tag = NUM_TAG;
        io_tag = NUM_TAG;
        for (int t = 0; t < NUM_TAG; t++) begin
          if (tags[t].live && tags[t].msg.func == 2 && tags[t].msg.sqid < NUM_FUNC) admin_tag = t;
          if (tags[t].live && tags[t].msg.func == 2 && tags[t].msg.sqid >= NUM_FUNC) io_tag = t;
        end
        if (admin_tag == NUM_TAG) fail("admin command of function 2 not seen");
        else tags[admin_tag].held = 1;
        if (io_tag == NUM_TAG) fail("I/O command of function 2 not seen");
        else tags[io_tag].held = 1;
        be_quiet = 0;
        wait_entries(2, 1);
        if (!track_dma_fn_light[2]) fail("function 2 not light with one I/O and one admin entry");
        if (io_tag < NUM_TAG) tags[io_tag].held = 0;
        wait_entries(2, 0);
        if (admin_tag < NUM_TAG) tags[admin_tag].held = 0;
        repeat (200) @(posedge clk);
        expect_light(2, 0);

        // Two functions cross the limit in adjacent cycles, both ways. Their frees are held and
        // then let go one per cycle.
        base = commands_seen;
        cqes_before = cqes_seen;
        near_before = light_near;
        be_quiet = 1;
        sqe_pend.push_back(make_sqe(0, 1, 8'h02));
        sqe_pend.push_back(make_sqe(1, 2, 8'h02));
        wait_commands(base + 2);
        expect_light(0, 1);
        expect_light(1, 1);
        sqe_pend.push_back(make_sqe(0, 3, 8'h02));
        sqe_pend.push_back(make_sqe(1, 2, 8'h02));
        wait_commands(base + 4);
        expect_light(0, 2);
        expect_light(1, 2);
        room_hold[1:0] = 2'b11;
        be_quiet = 0;
        while (cqes_seen < cqes_before + 4 && cycle < WATCHDOG - 1000) @(posedge clk);
        repeat (3) @(posedge clk);
        expect_light(0, 2);
        expect_light(1, 2);
        room_hold = '0;
        wait_entries(0, 0);
        wait_entries(1, 0);
        $display("track: %0d light changes within two cycles of another function's",
                 light_near - near_before);
        if (light_near - near_before < 2) fail("the two functions did not change in nearby cycles");

        // Reset of function 3 frees its three entries without CQEs while function 0 holds one
        base = commands_seen;
        cqes_before = cqes_seen;
        be_quiet = 1;
        for (int i = 0; i < 3; i++) sqe_pend.push_back(make_sqe(3, 1 + i, 8'h02));
        sqe_pend.push_back(make_sqe(0, 1, 8'h02));
        wait_commands(base + 4);
        expect_light(3, 3);
        expect_light(0, 1);
        life_fn_gen[3] = life_fn_gen[3] + 1'b1;
        gen_change_cycle[3] = cycle;
        @(posedge clk);
        life_track_abort_valid <= 1'b1;
        life_track_abort_func  <= FUNC_W'(3);
        @(posedge clk);
        life_track_abort_valid <= 1'b0;
        while (abort_done_seen[3] == 0 && cycle < WATCHDOG - 1000) @(posedge clk);
        repeat (3) @(posedge clk);
        expect_light(3, 0);
        expect_light(0, 1);
        if (cqes_seen != cqes_before) fail("CQE during the reset with only held commands");
        sqe_pend.push_back(make_sqe(3, 2, 8'h02));
        wait_commands(base + 5);
        expect_light(3, 1);
        be_quiet = 0;
        drain(20000);
        for (int f = 0; f < NUM_FUNC; f++) expect_light(f, 0);

        // Sparse random traffic
        ready_pct = 85;
        xfer_max = 2;
        express_pct = 20;
        express_stream = 1;
        for (int i = 0; i < 800; i++) begin
          int unsigned f;
          int unsigned kind;
          f = $urandom_range(NUM_FUNC - 1);
          kind = $urandom_range(99);
          if (kind < 8) sqe_pend.push_back(make_sqe(f, 0, 8'h06));
          else if (kind < 12) sqe_pend.push_back(make_sqe(f, 0, 8'h05));
          else if (kind < 14) sqe_pend.push_back(make_sqe(f, 0, OPC_ASYNC_EVENT));
          else begin
            sqe_pend.push_back(make_sqe(f, $urandom_range(4, 1), 8'h02));
            sqe_pend[$].express = ($urandom_range(99) < express_pct);
            if (sqe_pend[$].express) express_pend.push_back(sqe_pend.pop_back());
          end
          repeat ($urandom_range(30)) @(posedge clk);
        end
        drain(100000);
        for (int f = 0; f < NUM_FUNC; f++) begin
          expect_light(f, 0);
          $display("track: function %0d peak %0d entries, %0d falls and %0d rises of light, %0d cycles low",
                   f, light_peak[f], light_falls[f], light_rises[f], light_heavy_cycles[f]);
          if (light_falls[f] < 20 || light_rises[f] != light_falls[f])
            fail($sformatf("function %0d crossed one entry too seldom", f));
        end
        $display("track: %0d light changes within two cycles of another function's", light_near);
        if (light_near < 20) fail("functions seldom changed in nearby cycles");
      end
      "track_xfer": begin
        err_pct = 25;
        push_io(1500, 4'b1111);
        drain(100000);
      end
      "track_aer": begin
        for (int i = 0; i < 300; i++) begin
          if (i % 10 == 0) sqe_pend.push_back(make_sqe(i % NUM_FUNC, 0, OPC_ASYNC_EVENT));
          else sqe_pend.push_back(make_sqe(i % NUM_FUNC, 1 + i % 4, 8'h02));
          while (sqe_pend.size() > 8) @(posedge clk);
        end
        drain(100000);
        for (int t = 0; t < NUM_TAG; t++) begin
          if (tags[t].is_aer && !(tags[t].slot_returned && tags[t].slot_given)) begin
            fail($sformatf("event request tag %0d slot flow", t));
          end
        end
      end
      "track_aer_flood": begin
        // More held event requests than grant slots, while I/O keeps completing
        grant_delay = 400;
        for (int i = 0; i < 400; i++) begin
          if (i % 3 == 0) sqe_pend.push_back(make_sqe(i % NUM_FUNC, 0, OPC_ASYNC_EVENT));
          else sqe_pend.push_back(make_sqe(i % NUM_FUNC, 1 + i % 4, 8'h02));
          while (sqe_pend.size() > 8) @(posedge clk);
        end
        drain(200000);
        if (!aer_wait_seen) fail("no event completion ever waited for its slot request");
        for (int t = 0; t < NUM_TAG; t++) begin
          if (tags[t].is_aer && !(tags[t].slot_returned && tags[t].slot_given)) begin
            fail($sformatf("event request tag %0d slot flow", t));
          end
        end
      end
      "track_cqe_burst": begin
        // Function 0's back end completes 64 commands back to back while the completion engine
        // has room for 8 of its CQEs and frees each one slowly. Every CQE must be handed on
        // within 448 cycles of its COMPLETE, which leaves the completion engine's own 64 cycles
        // of the 512-cycle bound, and never sit ready while the engine has room.
        int unsigned base;
        ready_pct = 100;
        xfer_max = 0;
        early_pct = 0;
        drain(2000);
        room_cap = 8;
        free_delay_max = 40;
        base = cqes_seen;
        be_quiet = 1;
        for (int i = 0; i < 64; i++) sqe_pend.push_back(make_sqe(0, 1 + i % 4, 8'h02));
        while (batch_count < 64 && cycle < WATCHDOG - 1000) @(posedge clk);
        burst_watch = 1;
        be_quiet = 0;
        drain(20000);
        burst_watch = 0;
        $display("track: burst of 64, COMPLETE to CQE at most %0d cycles, ready with room at most %0d cycles, %0d waits for room",
                 burst_lat_max, burst_idle_max, room_parked);
        if (cqes_seen - base != 64) fail($sformatf("%0d CQEs for 64 commands", cqes_seen - base));
        if (room_parked == 0) fail("no CQE ever waited for room");
        if (burst_lat_max > 448) fail($sformatf("a CQE took %0d cycles", burst_lat_max));
        if (burst_idle_max > 8) fail($sformatf("a ready CQE sat %0d cycles beside free room", burst_idle_max));
      end
      "track_list_flush": begin
        // Function 1 resets while its CQEs wait for completion-engine room that never returns
        // during the reset. The reset must still empty its wait list.
        int unsigned start;
        room_cap  = 8;
        early_pct = 0;
        push_io(100, 4'b1111);
        room_hold[1] = 1'b1;
        push_io(300, 4'b1111);
        repeat (500) @(posedge clk);
        if (!dut.cqe_waiting[1]) fail("no CQE of function 1 waited for room");
        life_fn_gen[1] = life_fn_gen[1] + 1'b1;
        gen_change_cycle[1] = cycle;
        @(posedge clk);
        life_track_abort_valid <= 1'b1;
        life_track_abort_func  <= FUNC_W'(1);
        @(posedge clk);
        life_track_abort_valid <= 1'b0;
        start = cycle;
        while (dut.cqe_waiting[1] && cycle - start < 2000) @(posedge clk);
        if (dut.cqe_waiting[1]) fail("the reset left CQEs on function 1's wait list");
        $display("track: wait list of the reset function empty %0d cycles after the abort",
                 cycle - start);
        while (abort_done_seen[1] == 0 && cycle < WATCHDOG - 1000) @(posedge clk);
        room_hold[1] = 1'b0;
        drain(50000);
      end
      "track_multi_abort": begin
        // Three function resets and one SQ deletion start within 150 cycles with transfers in
        // flight. One sweep pass serves every pending scope, so all four retire within three
        // laps of the last acknowledgement (one lap to reach the lap boundary, one clean lap,
        // and one more for transfers that were still stopping), however many scopes there are.
        int unsigned last_ack;
        dma_delay_max = 400;
        xfer_max = 4;
        push_io(200, 4'b1111);
        repeat (100) @(posedge clk);
        sqdel_sqid = global_sq(0, 2);
        hold_sqdel = 1;
        for (int t = 0; t < NUM_TAG; t++) begin
          if (tags[t].live && tags[t].msg.sqid == QID_W'(sqdel_sqid)) tags[t].sq_deleted = 1;
        end
        for (int f = 1; f < NUM_FUNC; f++) begin
          life_fn_gen[f] = life_fn_gen[f] + 1'b1;
          gen_change_cycle[f] = cycle;
          @(posedge clk);
          life_track_abort_valid <= 1'b1;
          life_track_abort_func  <= FUNC_W'(f);
          @(posedge clk);
          life_track_abort_valid <= 1'b0;
          if (f == 1) begin
            qctx_track_sqabort_valid <= 1'b1;
            qctx_track_sqabort_sqid  <= QID_W'(sqdel_sqid);
            @(posedge clk);
            qctx_track_sqabort_valid <= 1'b0;
          end
          repeat (50) @(posedge clk);
        end
        while ((sqabort_done_seen == 0 || abort_done_seen[1] == 0 || abort_done_seen[2] == 0 ||
                abort_done_seen[3] == 0) && cycle < WATCHDOG - 1000) @(posedge clk);
        hold_sqdel = 0;
        if (ack_lap.size() != 4) fail($sformatf("%0d ABORT_ACKs for 4 scopes", ack_lap.size()));
        last_ack = 0;
        foreach (ack_lap[i]) if (ack_lap[i] > last_ack) last_ack = ack_lap[i];
        $display("track: last ABORT_ACK in lap %0d, SQ scope retired in lap %0d, function scopes in laps %0d %0d %0d",
                 last_ack, sq_done_lap, fn_done_lap[1], fn_done_lap[2], fn_done_lap[3]);
        for (int f = 1; f < NUM_FUNC; f++) begin
          if (fn_done_lap[f] > last_ack + 3) fail($sformatf("function %0d scope took extra laps", f));
        end
        if (sq_done_lap > last_ack + 3) fail("SQ scope took extra laps");
        drain(50000);
      end
      "track_aer_isolate": begin
        // Function 0's admin CQ stays full with every admin slot of the function taken by an
        // event request completed and waiting for its CQ slot, and function 1's event request
        // still completes within 40 cycles of its grant
        int unsigned done0;
        drain(2000);
        grant_delay = 20;
        slot_hold[0] = 1'b1;
        for (int i = 0; i < TAG_ADMIN_PER_FUNC; i++) begin
          sqe_pend.push_back(make_sqe(0, 0, OPC_ASYNC_EVENT));
        end
        done0 = 0;
        while (done0 < TAG_ADMIN_PER_FUNC && cycle < WATCHDOG - 1000) begin
          @(posedge clk);
          done0 = 0;
          for (int t = 0; t < NUM_TAG; t++)
            if (tags[t].live && tags[t].is_aer && tags[t].msg.func == 0 && tags[t].complete_taken) done0++;
        end
        aer_watch = 1;
        sqe_pend.push_back(make_sqe(1, 0, OPC_ASYNC_EVENT));
        repeat (2000) begin
          @(posedge clk);
          if (aer_other_seen) break;
        end
        aer_watch = 0;
        if (!aer_other_seen) fail("function 1's event completion never came");
        else if (aer_other_lat > grant_delay + 40)
          fail($sformatf("function 1's event completion took %0d cycles", aer_other_lat));
        $display("track: event completion beside a full admin CQ after %0d cycles", aer_other_lat);
        slot_hold = '0;
        drain(100000);
        for (int t = 0; t < NUM_TAG; t++) begin
          if (tags[t].is_aer && !(tags[t].slot_returned && tags[t].slot_given)) begin
            fail($sformatf("event request tag %0d slot flow", t));
          end
        end
      end
      "track_qctx": begin
        for (int i = 0; i < 200; i++) begin
          logic [7:0] opc;
          opc = (i % 3 == 0) ? 8'h05 : ((i % 3 == 1) ? 8'h01 : 8'h02);
          if (i % 5 == 0) opc = 8'h04;
          if (i % 7 == 0) opc = 8'h00;
          sqe_pend.push_back(make_sqe(i % NUM_FUNC, (i % 2 == 0) ? 0 : 1, opc));
          while (sqe_pend.size() > 8) @(posedge clk);
        end
        drain(100000);
      end
      "track_sq_abort": begin
        int unsigned victim;
        int unsigned aborted;
        // Long transfers on the victim SQ while other SQs keep running
        dma_delay_max = 600;
        xfer_max = 4;
        victim = global_sq(2, 3);
        push_io(120, 4'b1111);
        for (int i = 0; i < 40; i++) begin
          sqe_pend.push_back(make_sqe(2, 3, 8'h02));
          while (sqe_pend.size() > 8) @(posedge clk);
        end
        repeat (150) @(posedge clk);
        // Deletion: mark the SQ's live commands, later SQEs of it are aborted at once
        sqdel_sqid = victim;
        hold_sqdel = 1;
        for (int t = 0; t < NUM_TAG; t++) begin
          if (tags[t].live && tags[t].msg.sqid == QID_W'(victim)) begin
            tags[t].sq_deleted = 1;
            if (tags[t].dma_out != 0) aborted++;
          end
        end
        @(posedge clk);
        qctx_track_sqabort_valid <= 1'b1;
        qctx_track_sqabort_sqid  <= QID_W'(victim);
        @(posedge clk);
        qctx_track_sqabort_valid <= 1'b0;
        push_io(100, 4'b1011);
        while (sqabort_done_seen == 0 && cycle < WATCHDOG - 1000) @(posedge clk);
        hold_sqdel = 0;
        if (aborted == 0) fail("no transfer was in flight at the deletion");
        if (abort_seen.size() != 1 || !abort_seen[0].abort_sq || abort_seen[0].func != 2 ||
            abort_seen[0].sqid != 3) begin
          fail("ABORT message for the SQ");
        end
        drain(50000);
        for (int t = 0; t < NUM_TAG; t++) begin
          if (tags[t].msg.sqid == QID_W'(victim) && tags[t].sq_deleted && tags[t].live) begin
            fail($sformatf("deleted SQ tag %0d never completed", t));
          end
        end
        if (sqdel_exp.size() == 0);
        if (sqabort_done_seen != 1) fail("SQ abort done count");
        if (sqdel_cqes == 0) fail("no command completed as aborted by the deletion");
      end
      "track_fn_abort": begin
        dma_delay_max = 400;
        xfer_max = 4;
        push_io(200, 4'b1111);
        repeat (100) @(posedge clk);
        // Function 1 resets: generation first, then the abort
        life_fn_gen[1] = life_fn_gen[1] + 1'b1;
        gen_change_cycle[1] = cycle;
        @(posedge clk);
        life_track_abort_valid <= 1'b1;
        life_track_abort_func  <= FUNC_W'(1);
        @(posedge clk);
        life_track_abort_valid <= 1'b0;
        push_io(200, 4'b1101);
        while (abort_done_seen[1] == 0 && cycle < WATCHDOG - 1000) @(posedge clk);
        if (abort_seen.size() != 1 || abort_seen[0].abort_sq || abort_seen[0].func != 1) begin
          fail("ABORT message for the function");
        end
        drain(50000);
        if (abort_done_seen[1] != 1 || abort_done_seen[0] + abort_done_seen[2] + abort_done_seen[3] != 0) begin
          fail("abort done pulses");
        end
      end
      "track_reset_mid": begin
        dma_delay_max = 200;
        fork
          push_io(300, 4'b1111);
          begin
            repeat (600) @(posedge clk);
            rst_n <= 1'b0;
          end
        join_any
        disable fork;
        @(posedge clk);
        sqe_pend.delete();
        be_exp.delete();
        qc_exp.delete();
        dma_jobs.delete();
        free_jobs.delete();
        grant_tag.delete();
        grant_due.delete();
        qc_tag.delete();
        qc_due.delete();
        ack_due.delete();
        ack_seq.delete();
        early_return.delete();
        for (int t = 0; t < NUM_TAG; t++) tags[t] = '{default: 0};
        for (int f = 0; f < NUM_FUNC; f++) begin
          sqe_total[f] = 0;
          credit_total[f] = 0;
          sqe_admin_total[f] = 0;
          credit_admin_total[f] = 0;
        end
        fetch_track_sqe_valid <= 1'b0;
        be_rsp_valid <= 1'b0;
        dma_track_done_valid <= 1'b0;
        qctx_track_rsp_valid <= 1'b0;
        repeat (2) @(posedge clk);
        if (fetch_track_sqe_ready || be_rsp_ready || dma_track_done_ready || qctx_track_rsp_ready ||
            be_cmd_valid || track_cpl_cqe_valid || track_dma_xfer_valid || track_fn_busy != '0) begin
          fail("handshakes active during reset");
        end
        rst_n <= 1'b1;
        sqe_pend.push_back(make_sqe(3, 2, 8'h02));
        repeat (NUM_TAG - 2) begin
          @(posedge clk);
          if (fetch_track_sqe_ready) fail("SQE taken before the free list was refilled");
        end
        push_io(300, 4'b1111);
        drain(100000);
      end
      "track_cpl_room": begin
        // Function 1's CQEs stop finding room in the completion engine for 2,000 cycles while
        // the other functions keep completing, each within 40 cycles of its COMPLETE
        room_cap  = 8;
        early_pct = 0;
        push_io(100, 4'b1111);
        room_hold[1] = 1'b1;
        room_watch   = 1;
        push_io(400, 4'b1111);
        repeat (2000) @(posedge clk);
        room_watch   = 0;
        room_hold[1] = 1'b0;
        drain(100000);
        $display(
            "track: %0d CQEs of other functions while function 1 had no room, %0d cycles at most after COMPLETE; %0d CQEs waited for room",
            room_other_cqes, room_lat_max, room_parked);
        if (room_parked == 0) fail("no CQE ever waited for room");
        if (room_other_cqes < 200)
          fail($sformatf("only %0d other CQEs while blocked", room_other_cqes));
        if (room_lat_max > 40)
          fail($sformatf("a CQE of another function waited %0d cycles", room_lat_max));
      end
      "track_timeout": begin
        hold_func1 = 1;
        xfer_max = 1;
        fw_fn_cfg[1].cmd_timeout = 16'd3;
        push_io(150, 4'b0011);
        repeat (2 * NUM_TAG + 1000) @(posedge clk);
        for (int t = 0; t < NUM_TAG; t++) begin
          if (tags[t].live && tags[t].held && !tags[t].timeout_seen) begin
            fail($sformatf("held tag %0d not timed out", t));
          end
        end
        // Let the held commands finish
        for (int t = 0; t < NUM_TAG; t++) tags[t].held = 0;
        hold_func1 = 0;
        drain(50000);
        if (events_seen == 0) fail("no timeout events");
      end
      default: begin
        $display("TEST FAILED: %s: unknown test", test_name);
        $fatal(1);
      end
    endcase

    check_end();
    if (errors != 0) begin
      $display("TEST FAILED: %s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("track: %0d COMMANDs, %0d CQEs, %0d events", commands_seen, cqes_seen, events_seen);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
