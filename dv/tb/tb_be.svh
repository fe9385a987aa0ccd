// Back end model: firmware and flash on the command streams, the AXI buffer and APB

typedef class host_cmd;

// Read data the media returns, one dword per namespace dword address
function automatic bit [31:0] media_dword(int func, longint unsigned dw_addr);
  bit [63:0] x = (64'(func) << 56) ^ (dw_addr * 64'h9e3779b97f4a7c15);
  x ^= x >> 29;
  x *= 64'hbf58476d1ce4e5b9;
  x ^= x >> 32;
  return x[31:0];
endfunction

function automatic bit [7:0] media_byte(int func, longint unsigned byte_addr);
  bit [31:0] w = media_dword(func, byte_addr >> 2);
  return w[(byte_addr&3)*8+:8];
endfunction

localparam longint unsigned IDENTIFY_BASE = 64'h0000_4000_0000_0000;

class be_tag_t;
  bit busy;
  int func;
  int sqid;
  int cid;
  bit [7:0] opc;
  bit [511:0] sqe;
  bit to_ctrl;
  bit has_data;
  longint unsigned media_addr;
  int total;
  int next_off;
  // Offset where the first XFER ends when the transfer is split, else 0
  int split_at;
  bit xfer_out;
  int xfer_off;
  int xfer_len;
  longint unsigned xfer_buf;
  bit aborted;
  bit held;
  int gen;
  bit [STATUS_W-1:0] first_err;
  host_cmd cmd;
  // XFER length of a command split by xfer_split_pct, 0 when it is not split
  int split_len;
  // COMMANDs taken before this one
  longint unsigned arrival;
endclass

typedef struct {
  longint unsigned due;
  int tag;
  int gen;
  int kind;  // 0 XFER, 1 COMPLETE
} be_action_t;

typedef struct {
  be_rsp_t msg;
  longint unsigned due;
  int abort_idx;
} be_out_t;

// A COMMAND taken at once and held until the back end serves it
typedef struct {
  int tag;
  int gen;
  longint unsigned arrival;
} be_wait_t;

typedef struct {
  int func;
  bit sq;
  int sqid;
  int seq;
  longint cmd_cycle;
  longint ack_cycle;
} be_abort_t;

typedef struct {
  int id;
  longint unsigned addr;
  int len;
  longint unsigned due;
} axi_burst_t;

class back_end;
  virtual tb_if vif;
  tb_knobs knobs;
  tb_rng rng;
  host_drv host;
  byte_mem buffer;

  be_tag_t tags[int];
  be_action_t actions[$];
  be_out_t out_q[$];
  be_abort_t aborts[$];
  longint unsigned commands;
  longint unsigned completes;
  longint command_cycle[$];
  int cmd_func_log[$];
  // I/O commands in dispatch order: host SQID and cycle beside cmd_func_log
  int cmd_sq_log[$];
  longint cmd_cycle_log[$];
  longint unsigned xfer_bytes_by_func[int];
  bit xfer_active[int];
  longint unsigned next_due;
  // Latency probe: cycle of the last COMMAND seen for (func, sqid, cid)
  longint cmd_seen_cycle[longint unsigned];
  // Per-function latency in place of knobs.be_latency
  int latency_of[int];
  // COMPLETEs of a function kept back until release_completes
  bit hold_completes[int];
  int held_completes[int][$];
  // A slow back end takes at most one COMMAND in this many cycles (0 takes one every cycle)
  int unsigned cmd_interval;
  int unsigned since_command = 0;
  // A holding back end takes every COMMAND at once and starts one of them in this many cycles
  // (0 starts each at once), taking the oldest of the function that has the fewest waiting
  int unsigned hold_interval;
  be_wait_t waiting[int][$];
  int waiting_total = 0;
  longint unsigned next_service = 0;

  // AXI state
  axi_burst_t ar_q[$];
  axi_burst_t r_cur;
  bit r_active;
  int r_beat;
  axi_burst_t aw_q[$];
  int w_beat;
  axi_burst_t b_q[$];
  longint unsigned axi_read_beats;
  longint unsigned axi_write_beats;

  // Commands split into 2 to 4 XFERs of about equal length, in percent. The pieces are whole
  // 64-byte lines, so every buffer address stays aligned.
  int unsigned xfer_split_pct;
  // be_cmd_ready held low by a test until this cycle
  longint unsigned cmd_hold_until;
  // Functions whose next XFER is sent only after the XFER_DONE of the previous one, with the
  // XFERs held back until then
  bit serial_xfer[int];
  int serial_open[int];
  be_action_t serial_wait[int][$];
  // Functions whose commands are worked on one at a time. A command's first action waits until
  // the block has taken the COMPLETE of the function's open command, and the oldest waiting
  // command goes next.
  bit serial_command[int];
  int serial_command_tag[int];
  be_action_t serial_command_wait[int][$];

  // APB
  bit apb_lock;

  function new(virtual tb_if vif, tb_knobs knobs, tb_rng rng);
    this.vif = vif;
    this.knobs = knobs;
    this.rng = rng;
    buffer = new();
  endfunction

  static function longint unsigned buf_base(int tag);
    return longint'(tag) << 17;
  endfunction

  function be_tag_t tag_rec(int tag);
    if (!tags.exists(tag)) tags[tag] = new();
    return tags[tag];
  endfunction

  function void schedule(int tag, int kind, int delay);
    be_action_t a;
    // A test may hold a command's first action longer, once
    if (tags[tag].cmd != null && tags[tag].cmd.be_hold > 0) begin
      delay = tags[tag].cmd.be_hold;
      tags[tag].cmd.be_hold = 0;
    end
    a.due  = cyc + delay;
    a.tag  = tag;
    a.gen  = tags[tag].gen;
    a.kind = kind;
    actions.push_back(a);
    if (a.due < next_due) next_due = a.due;
  endfunction

  function void send(be_rsp_t msg, int abort_idx = -1);
    be_out_t o;
    o.msg = msg;
    o.due = cyc;
    o.abort_idx = abort_idx;
    out_q.push_back(o);
  endfunction

  // COMMAND
  function void on_command(be_cmd_t c);
    be_tag_t t;
    int tag = int'(c.tag);
    bit [31:0] cdw0 = c.sqe[31:0];
    bit [31:0] cdw10 = c.sqe[10*32+:32];
    bit [31:0] cdw11 = c.sqe[11*32+:32];
    bit [31:0] cdw12 = c.sqe[12*32+:32];
    commands++;
    since_command = 0;
    command_cycle.push_back(longint'(cyc));
    if (tag >= TB_NUM_TAG) tb_fail($sformatf("be_cmd: COMMAND tag %0d out of range", tag));
    t = tag_rec(tag);
    if (t.busy) tb_fail($sformatf("be_cmd: COMMAND reuses busy tag %0d", tag));
    t.busy = 1;
    t.func = int'(c.func);
    t.sqid = int'(c.sqid);
    t.cid = int'(cdw0[31:16]);
    t.opc = cdw0[7:0];
    t.sqe = c.sqe;
    t.aborted = 0;
    t.held = 0;
    t.xfer_out = 0;
    t.next_off = 0;
    t.first_err = 0;
    t.has_data = 0;
    t.arrival = commands - 1;
    t.gen++;
    cmd_seen_cycle[{16'(t.func), 16'(t.sqid), 16'(t.cid)}] = longint'(cyc);
    if (t.sqid != 0) begin
      cmd_func_log.push_back(t.func);
      cmd_sq_log.push_back(t.sqid);
      cmd_cycle_log.push_back(longint'(cyc));
    end
    t.cmd = (host != null) ? host.on_be_command(t.func, t.sqid, t.cid, c.sqe, tag) : null;

    if (t.sqid == 0) begin
      case (t.opc)
        8'h06: begin
          t.has_data = 1;
          t.to_ctrl = 0;
          t.total = 4096;
          t.media_addr = IDENTIFY_BASE + (longint'(cdw10[7:0]) << 12);
        end
        8'h0c: t.held = 1;
        OPC_CREATE_CQ, OPC_CREATE_SQ, OPC_DELETE_CQ, OPC_DELETE_SQ:
        tb_fail($sformatf("be_cmd: queue create/delete opcode %02h reached the back end", t.opc));
        default: ;
      endcase
    end else begin
      case (t.opc)
        8'h01, 8'h02: begin
          t.has_data = 1;
          t.to_ctrl = (t.opc == 8'h01);
          t.total = (int'(cdw12[15:0]) + 1) * knobs.lba_size;
          t.media_addr = {cdw11, cdw10} * knobs.lba_size;
        end
        default: ;
      endcase
    end
    t.split_at = 0;
    if (t.has_data && t.total >= 128 && knobs.be_split_pct > 0 && rng.chance(knobs.be_split_pct))
      t.split_at = 64 * int'(rng.range(1, (t.total - 1) / 64));
    if (t.held) return;
    if (hold_interval != 0) begin
      be_wait_t w;
      w.tag = tag;
      w.gen = t.gen;
      w.arrival = cyc;
      waiting[t.func].push_back(w);
      waiting_total++;
      return;
    end
    start_command(tag);
  endfunction

  function void start_command(int tag);
    be_tag_t t = tags[tag];
    if (latency_of.exists(t.func)) schedule(tag, t.has_data ? 0 : 1, latency_of[t.func]);
    else
      schedule(tag, t.has_data ? 0 : 1, knobs.be_latency + int'(rng.range(0, knobs.be_latency / 2)));
  endfunction

  // A waiting command whose tag was aborted or taken again is dropped
  function bit wait_live(be_wait_t w);
    return tags[w.tag].busy && !tags[w.tag].aborted && tags[w.tag].gen == w.gen;
  endfunction

  // Start the next waiting command
  function void serve_waiting();
    int best = -1;
    be_wait_t w;
    foreach (waiting[f]) begin
      while (waiting[f].size() > 0 && !wait_live(waiting[f][0])) begin
        void'(waiting[f].pop_front());
        waiting_total--;
      end
      if (waiting[f].size() == 0) continue;
      if (best < 0 || waiting[f].size() < waiting[best].size() ||
          (waiting[f].size() == waiting[best].size() &&
           waiting[f][0].arrival < waiting[best][0].arrival))
        best = f;
    end
    if (best < 0) return;
    w = waiting[best].pop_front();
    waiting_total--;
    start_command(w.tag);
    next_service = cyc + hold_interval;
  endfunction

  // Leave the holding mode and start every command still waiting
  function void release_waiting();
    hold_interval = 0;
    foreach (waiting[f]) begin
      foreach (waiting[f][i]) begin
        if (wait_live(waiting[f][i])) start_command(waiting[f][i].tag);
      end
    end
    waiting.delete();
    waiting_total = 0;
  endfunction

  // Ready may wait for valid, so only a COMMAND offered inside the interval is held back
  function bit command_too_soon();
    if (cmd_interval == 0) return 0;
    if (!vif.be_cmd_valid || vif.be_cmd.kind != BE_COMMAND) return 0;
    return since_command + 1 < cmd_interval;
  endfunction

  // Send the kept COMPLETEs of a function back to back
  function void release_completes(int func);
    if (!held_completes.exists(func)) return;
    foreach (held_completes[func][i]) begin
      be_tag_t t = tags[held_completes[func][i]];
      be_rsp_t m = '0;
      if (!t.busy || t.aborted) continue;
      m.kind = BE_COMPLETE;
      m.tag = TAG_W'(held_completes[func][i]);
      m.status = ST_SUCCESS;
      m.dw0 = 32'ha5a5_0000 ^ 32'(t.cid);
      m.dw1 = 32'h5a5a_0000 | 32'(t.func);
      send(m);
    end
    held_completes.delete(func);
  endfunction

  // Complete up to count held Asynchronous Event Requests of a function
  function int complete_events(int func, int count);
    int done = 0;
    foreach (tags[i]) begin
      if (done < count && tags[i].busy && tags[i].held && !tags[i].aborted &&
          tags[i].func == func && tags[i].opc == OPC_ASYNC_EVENT) begin
        tags[i].held = 0;
        schedule(i, 1, 0);
        done++;
      end
    end
    return done;
  endfunction

  function void do_action(be_action_t a);
    be_tag_t t = tags[a.tag];
    be_rsp_t m = '0;
    bit [31:0] word;
    if (a.gen != t.gen || !t.busy || t.aborted) return;
    if (serial_command.exists(t.func) && !serial_command_start(a)) return;
    if (a.kind == 0) begin
      int chunk;
      if (serial_xfer.exists(t.func) && serial_open[t.func] > 0) begin
        serial_wait[t.func].push_back(a);
        return;
      end
      if (t.next_off == 0) begin
        t.split_len = 0;
        if (xfer_split_pct > 0 && t.total >= 8 && rng.chance(xfer_split_pct)) begin
          int pieces = int'(rng.range(2, 4));
          t.split_len = ((t.total + 64 * pieces - 1) / (64 * pieces)) * 64;
        end
      end
      chunk = (t.split_len != 0) ? t.split_len :
          (knobs.be_xfer_chunk == 0) ? t.total : int'(knobs.be_xfer_chunk);
      if (chunk > t.total - t.next_off) chunk = t.total - t.next_off;
      if (t.next_off < t.split_at && chunk > t.split_at - t.next_off)
        chunk = t.split_at - t.next_off;
      t.xfer_off = t.next_off;
      t.xfer_len = chunk;
      t.xfer_buf = buf_base(a.tag) + t.next_off;
      for (int i = 0; i < chunk; i += 64) begin
        bit [511:0] line = '1;
        bit [ 63:0] strb = '1;
        if (!t.to_ctrl)
          for (int b = 0; b < 64 && i + b < chunk; b++) begin
            longint unsigned addr = t.media_addr + t.xfer_off + i + b;
            if (b == 0 || addr[1:0] == 0) word = media_dword(t.func, addr >> 2);
            if (addr[1:0] == 0 && b % 4 == 0 && i + b + 4 <= chunk) begin
              line[b*8+:32] = word;
              b += 3;
            end else begin
              line[b*8+:8] = word[addr[1:0]*8+:8];
            end
          end
        buffer.wr_line(t.xfer_buf + i, line, strb);
        rm.buf_write(t.xfer_buf + i, line, strb);
      end
      t.xfer_out = 1;
      xfer_active[a.tag] = 1;
      if (!xfer_bytes_by_func.exists(t.func)) xfer_bytes_by_func[t.func] = 0;
      xfer_bytes_by_func[t.func] += longint'(chunk);
      m.kind = BE_XFER;
      m.tag = TAG_W'(a.tag);
      m.to_ctrl = t.to_ctrl;
      m.offset = 32'(t.xfer_off);
      m.length = XFER_LEN_W'(chunk);
      m.total = 32'(t.total);
      m.buf_addr = AXI_ADDR_W'(t.xfer_buf);
      send(m);
      if (serial_xfer.exists(t.func)) serial_open[t.func]++;
    end else begin
      if (hold_completes.exists(t.func)) begin
        held_completes[t.func].push_back(a.tag);
        return;
      end
      m.kind = BE_COMPLETE;
      m.tag = TAG_W'(a.tag);
      m.status = ST_SUCCESS;
      m.dw0 = 32'ha5a5_0000 ^ 32'(t.cid);
      m.dw1 = 32'h5a5a_0000 | 32'(t.func);
      send(m);
    end
  endfunction

  function void on_xfer_done(be_cmd_t c);
    int tag = int'(c.tag);
    be_tag_t t;
    bit [511:0] line;
    cov.xfer_done(tag, c.status);
    if (!tags.exists(tag) || !tags[tag].busy || !tags[tag].xfer_out) begin
      tb_fail($sformatf("be_cmd: XFER_DONE for tag %0d with no XFER outstanding", tag));
      return;
    end
    t = tags[tag];
    t.xfer_out = 0;
    xfer_active.delete(tag);
    if (serial_xfer.exists(t.func)) begin
      serial_open[t.func]--;
      release_serial(t.func);
    end
    if (t.cmd != null) begin
      t.cmd.xfer_done_cycle = longint'(cyc);
      t.cmd.xfer_done_status = c.status;
    end
    if (t.aborted) begin
      t.busy = 0;
      return;
    end
    if (c.status == ST_SUCCESS) begin
      if (t.to_ctrl && t.cmd != null)
        for (int i = 0; i < t.xfer_len; i++) begin
          bit [7:0] want = t.cmd.wdata[t.xfer_off+i];
          bit [7:0] got;
          if (i == 0 || ((t.xfer_buf + i) & 63) == 0) line = buffer.rd_line(t.xfer_buf + i);
          got = line[((t.xfer_buf+i)&63)*8+:8];
          if (want != got) begin
            tb_fail($sformatf(
                    "write data f%0d sq%0d cid%0d byte %0d: buffer 0x%02h, host 0x%02h",
                    t.func,
                    t.sqid,
                    t.cid,
                    t.xfer_off + i,
                    got,
                    want
                    ));
            break;
          end
        end
      t.next_off += t.xfer_len;
      if (t.next_off < t.total) schedule(tag, 0, knobs.be_latency / 4);
      else schedule(tag, 1, knobs.be_latency / 4);
    end else begin
      if (t.first_err == 0) t.first_err = c.status;
      if (t.cmd != null && t.cmd.xfer_err_cycle < 0) t.cmd.xfer_err_cycle = longint'(cyc);
      if (host != null) host.on_xfer_error(t.func, t.sqid, t.cid, c.status);
      schedule(tag, 1, knobs.be_latency / 4);
    end
  endfunction

  // Open a command of a one-at-a-time function, or hold its action back
  function bit serial_command_start(be_action_t a);
    int func = tags[a.tag].func;
    if (!serial_command_tag.exists(func) || serial_command_tag[func] < 0) begin
      serial_command_tag[func] = a.tag;
      return 1;
    end
    if (serial_command_tag[func] == a.tag) return 1;
    serial_command_wait[func].push_back(a);
    return 0;
  endfunction

  // Close the open command of a one-at-a-time function and start its oldest waiting one
  function void serial_command_end(int func, int tag);
    if (!serial_command_tag.exists(func) || serial_command_tag[func] != tag) return;
    serial_command_tag[func] = -1;
    while (serial_command_tag[func] < 0 && serial_command_wait.exists(func) &&
           serial_command_wait[func].size() > 0) begin
      int pick = -1;
      be_action_t a;
      for (int i = 0; i < serial_command_wait[func].size(); i++) begin
        be_action_t w = serial_command_wait[func][i];
        if (w.gen != tags[w.tag].gen || !tags[w.tag].busy || tags[w.tag].aborted) begin
          serial_command_wait[func].delete(i);
          i--;
        end else if (pick < 0 ||
                     tags[w.tag].arrival < tags[serial_command_wait[func][pick].tag].arrival) begin
          pick = i;
        end
      end
      if (pick < 0) return;
      a = serial_command_wait[func][pick];
      serial_command_wait[func].delete(pick);
      do_action(a);
    end
  endfunction

  // The next held XFER of a serial function, skipping those of commands that went away
  function void release_serial(int func);
    while (serial_open[func] == 0 && serial_wait.exists(func) && serial_wait[func].size() > 0)
      do_action(serial_wait[func].pop_front());
  endfunction

  function void on_abort(be_cmd_t c);
    be_abort_t a;
    be_rsp_t   m = '0;
    a.func = int'(c.func);
    a.sq = c.abort_sq;
    a.sqid = int'(c.sqid);
    a.seq = int'(c.seq);
    a.cmd_cycle = longint'(cyc);
    a.ack_cycle = -1;
    foreach (tags[i]) begin
      be_tag_t t = tags[i];
      if (t.busy && t.func == a.func && (!a.sq || t.sqid == a.sqid)) begin
        t.aborted = 1;
        t.gen++;
      end
    end
    if (serial_command_tag.exists(a.func) && serial_command_tag[a.func] >= 0 &&
        tags[serial_command_tag[a.func]].aborted)
      serial_command_end(a.func, serial_command_tag[a.func]);
    aborts.push_back(a);
    if (host != null) host.on_be_abort(a.func, a.sq, a.sqid);
    m.kind = BE_ABORT_ACK;
    m.seq  = c.seq;
    send(m, aborts.size() - 1);
  endfunction

  function void on_rsp_accepted(be_out_t o);
    if (o.msg.kind == BE_XFER && tags[int'(o.msg.tag)].cmd != null)
      tags[int'(o.msg.tag)].cmd.xfer_cycle = longint'(cyc);
    case (o.msg.kind)
      BE_XFER: rm.be_xfer(o.msg);
      BE_COMPLETE: rm.be_complete(o.msg);
      default: rm.be_abort_ack(int'(o.msg.seq));
    endcase
    if (o.msg.kind == BE_COMPLETE) begin
      if (tags[int'(o.msg.tag)].cmd != null) tags[int'(o.msg.tag)].cmd.complete_cycle = longint'(cyc);
      tags[int'(o.msg.tag)].busy = 0;
      completes++;
      serial_command_end(tags[int'(o.msg.tag)].func, int'(o.msg.tag));
    end
    if (o.msg.kind == BE_ABORT_ACK) begin
      be_abort_t a = aborts[o.abort_idx];
      aborts[o.abort_idx].ack_cycle = longint'(cyc);
      foreach (tags[i]) begin
        be_tag_t t = tags[i];
        if (t.busy && t.aborted && t.func == a.func && (!a.sq || t.sqid == a.sqid) && !t.xfer_out)
          t.busy = 0;
      end
    end
  endfunction

  function void reset_state();
    tags.delete();
    actions.delete();
    waiting.delete();
    waiting_total = 0;
    xfer_active.delete();
    serial_open.delete();
    serial_wait.delete();
    serial_command_tag.delete();
    serial_command_wait.delete();
    next_due = '1;
    out_q.delete();
    ar_q.delete();
    aw_q.delete();
    b_q.delete();
    r_active = 0;
    w_beat   = 0;
  endfunction

  // Buffer windows the block may reach over AXI: outstanding XFERs of the matching direction
  function bit in_window(longint unsigned addr, bit to_ctrl);
    // Each tag's buffer starts at buf_base, so the tag's own XFER is tried first
    int own = int'(addr >> 17);
    if (xfer_active.exists(own) && tags[own].busy && tags[own].xfer_out &&
        tags[own].to_ctrl == to_ctrl && addr >= tags[own].xfer_buf &&
        addr < tags[own].xfer_buf + tags[own].xfer_len)
      return 1;
    foreach (xfer_active[i])
    if (tags[i].busy && tags[i].xfer_out && tags[i].to_ctrl == to_ctrl &&
          addr >= tags[i].xfer_buf && addr < tags[i].xfer_buf + tags[i].xfer_len)
      return 1;
    return 0;
  endfunction

  function void check_burst(string ch, int id, longint unsigned addr, int len, int size, int burst);
    if (size != 6) tb_fail($sformatf("AXI %s: size %0d, expected 6", ch, size));
    if (burst != 1) tb_fail($sformatf("AXI %s: burst type %0d, expected INCR", ch, burst));
    if (len > 63) tb_fail($sformatf("AXI %s: len %0d above 63", ch, len));
    if (addr[5:0] != 0) tb_fail($sformatf("AXI %s: address 0x%0h not 64-byte aligned", ch, addr));
    if ((addr & 12'hfff) + (len + 1) * 64 > 4096)
      tb_fail($sformatf("AXI %s: burst at 0x%0h crosses 4 KiB", ch, addr));
    if (id >= NUM_XCTX) tb_fail($sformatf("AXI %s: id %0d is not a transfer context", ch, id));
  endfunction

  task be_loop();
    forever begin
      bit cmd_take;
      bit rsp_take;
      bit rsp_held;
      be_cmd_t c;
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        @(negedge vif.clk);
        vif.be_rsp_valid = 1'b0;
        vif.be_cmd_ready = 1'b0;
        continue;
      end
      if (since_command < cmd_interval) since_command++;
      cmd_take = vif.be_cmd_valid && vif.be_cmd_ready;
      rsp_take = vif.be_rsp_valid && vif.be_rsp_ready;
      rsp_held = vif.be_rsp_valid && !vif.be_rsp_ready;
      c = vif.be_cmd;
      if (rsp_take) begin
        on_rsp_accepted(out_q[0]);
        void'(out_q.pop_front());
      end
      if (cmd_take) begin
        case (c.kind)
          BE_COMMAND: rm.be_command(int'(c.tag), int'(c.func), int'(c.sqid), c.sqe);
          BE_XFER_DONE: rm.be_xfer_done(int'(c.tag), int'(c.status));
          BE_ABORT: rm.be_abort(int'(c.func), c.abort_sq, int'(c.sqid), int'(c.seq));
          default: ;
        endcase
        case (c.kind)
          BE_COMMAND: on_command(c);
          BE_XFER_DONE: on_xfer_done(c);
          BE_ABORT: on_abort(c);
          default: tb_fail($sformatf("be_cmd: kind %0d", c.kind));
        endcase
      end
      if (hold_interval != 0 && waiting_total > 0 && next_service <= cyc) serve_waiting();
      if (next_due <= cyc) begin
        next_due = '1;
        for (int i = 0; i < actions.size(); i++)
        if (actions[i].due <= cyc) begin
          do_action(actions[i]);
          actions.delete(i);
          i--;
        end else if (actions[i].due < next_due) begin
          next_due = actions[i].due;
        end
      end
      @(negedge vif.clk);
      vif.be_cmd_ready = vif.rst_n &&
          !(knobs.be_cmd_stall_pct > 0 && rng.chance(knobs.be_cmd_stall_pct)) &&
          !command_too_soon() && cyc >= cmd_hold_until;
      if (!rsp_held) begin
        if (out_q.size() > 0 && !(knobs.be_rsp_gap_pct > 0 && rng.chance(
                knobs.be_rsp_gap_pct
            ))) begin
          vif.be_rsp_valid = 1'b1;
          vif.be_rsp = out_q[0].msg;
        end else begin
          vif.be_rsp_valid = 1'b0;
        end
      end
    end
  endtask

  task axi_loop();
    axi_burst_t b;
    forever begin
      bit ar_take;
      bit r_take;
      bit aw_take;
      bit w_take;
      bit b_take;
      bit r_held;
      bit b_held;
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        reset_axi();
        @(negedge vif.clk);
        drive_axi_idle();
        continue;
      end
      ar_take = vif.axi_arvalid && vif.axi_arready;
      r_take  = vif.axi_rvalid && vif.axi_rready;
      r_held  = vif.axi_rvalid && !vif.axi_rready;
      aw_take = vif.axi_awvalid && vif.axi_awready;
      w_take  = vif.axi_wvalid && vif.axi_wready;
      b_take  = vif.axi_bvalid && vif.axi_bready;
      b_held  = vif.axi_bvalid && !vif.axi_bready;
      if (ar_take) begin
        b.id   = int'(vif.axi_arid);
        b.addr = longint'(vif.axi_araddr);
        b.len  = int'(vif.axi_arlen);
        b.due  = cyc + knobs.axi_latency;
        check_burst("AR", b.id, b.addr, b.len, int'(vif.axi_arsize), int'(vif.axi_arburst));
        rm.axi_read(b.addr, b.len + 1);
        for (int i = 0; i <= b.len; i++)
        if (!in_window(b.addr + 64 * i, 0))
          tb_fail($sformatf(
                  "AXI read at 0x%0h outside every controller-to-host XFER buffer", b.addr + 64 * i
                  ));
        ar_q.push_back(b);
      end
      if (r_take) begin
        axi_read_beats++;
        r_beat++;
        if (r_beat > r_cur.len) r_active = 0;
      end
      if (aw_take) begin
        b.id   = int'(vif.axi_awid);
        b.addr = longint'(vif.axi_awaddr);
        b.len  = int'(vif.axi_awlen);
        b.due  = 0;
        check_burst("AW", b.id, b.addr, b.len, int'(vif.axi_awsize), int'(vif.axi_awburst));
        aw_q.push_back(b);
      end
      if (w_take) begin
        if (aw_q.size() == 0) begin
          tb_fail("AXI: write data ahead of its address is not supported by this model");
        end else begin
          longint unsigned addr = aw_q[0].addr + 64 * w_beat;
          bit [63:0] strb = vif.axi_wstrb;
          axi_write_beats++;
          if (strb != 0 && !in_window(addr, 1))
            tb_fail($sformatf(
                    "AXI write at 0x%0h outside every host-to-controller XFER buffer", addr));
          buffer.wr_line(addr, vif.axi_wdata, strb);
          rm.axi_write(addr, vif.axi_wdata, strb);
          if (vif.axi_wlast != (w_beat == aw_q[0].len))
            tb_fail($sformatf(
                    "AXI: wlast %0b on beat %0d of len %0d", vif.axi_wlast, w_beat, aw_q[0].len));
          w_beat++;
          if (w_beat > aw_q[0].len) begin
            b = aw_q.pop_front();
            b.due = cyc + knobs.axi_latency;
            b_q.push_back(b);
            w_beat = 0;
          end
        end
      end
      if (b_take) void'(b_q.pop_front());
      @(negedge vif.clk);
      vif.axi_arready = !(knobs.axi_stall_pct > 0 && rng.chance(knobs.axi_stall_pct));
      vif.axi_awready = !(knobs.axi_stall_pct > 0 && rng.chance(knobs.axi_stall_pct));
      vif.axi_wready = (aw_q.size() > 0) &&
          !(knobs.axi_stall_pct > 0 && rng.chance(knobs.axi_stall_pct));
      if (!r_held) begin
        if (!r_active) begin
          // Oldest due burst of a randomly chosen ID, so IDs may complete out of order
          int pick = -1;
          int seen_ids  [int];
          for (int i = 0; i < ar_q.size(); i++) begin
            if (!seen_ids.exists(ar_q[i].id)) begin
              seen_ids[ar_q[i].id] = 1;
              if (ar_q[i].due <= cyc && (pick < 0 || rng.chance(30))) pick = i;
            end
          end
          if (pick >= 0) begin
            r_cur = ar_q[pick];
            ar_q.delete(pick);
            r_active = 1;
            r_beat   = 0;
          end
        end
        if (r_active && !(knobs.axi_stall_pct > 0 && rng.chance(knobs.axi_stall_pct))) begin
          vif.axi_rvalid = 1'b1;
          vif.axi_rid = AXI_ID_W'(r_cur.id);
          vif.axi_rdata = buffer.rd_line(r_cur.addr + 64 * r_beat);
          vif.axi_rresp = axi_fault_resp(r_cur.addr, 0);
          vif.axi_rlast = (r_beat == r_cur.len);
        end else begin
          vif.axi_rvalid = 1'b0;
        end
      end
      if (!b_held) begin
        if (b_q.size() > 0 && b_q[0].due <= cyc) begin
          vif.axi_bvalid = 1'b1;
          vif.axi_bid = AXI_ID_W'(b_q[0].id);
          vif.axi_bresp = axi_fault_resp(b_q[0].addr, 1);
        end else begin
          vif.axi_bvalid = 1'b0;
        end
      end
    end
  endtask

  // Error response for a buffer burst whose command asked for one. Codes 1 and 2 are SLVERR and
  // DECERR on reads, 3 and 4 the same on writes
  function bit [1:0] axi_fault_resp(longint unsigned addr, bit write);
    int tag = int'(addr >> 17);
    int code;
    if (!tags.exists(tag) || !tags[tag].busy || tags[tag].cmd == null) return 2'b00;
    if (addr - buf_base(tag) < longint'(tags[tag].cmd.axi_fault_from)) return 2'b00;
    code = tags[tag].cmd.axi_fault;
    if (write) code -= 2;
    if (code == 1) return 2'b10;
    if (code == 2) return 2'b11;
    return 2'b00;
  endfunction

  function void reset_axi();
    ar_q.delete();
    aw_q.delete();
    b_q.delete();
    r_active = 0;
    w_beat   = 0;
  endfunction

  function void drive_axi_idle();
    vif.axi_arready = 1'b0;
    vif.axi_awready = 1'b0;
    vif.axi_wready  = 1'b0;
    vif.axi_rvalid  = 1'b0;
    vif.axi_bvalid  = 1'b0;
    vif.axi_rlast   = 1'b0;
  endfunction

  // APB, one access at a time
  task apb_access(bit write, int addr, bit [31:0] wdata, output bit [31:0] rdata,
                  output bit slverr);
    int waited = 0;
    while (apb_lock) @(posedge vif.clk);
    apb_lock = 1;
    @(negedge vif.clk);
    vif.apb_psel = 1'b1;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite = write;
    vif.apb_paddr = APB_ADDR_W'(addr);
    vif.apb_pwdata = wdata;
    @(negedge vif.clk);
    vif.apb_penable = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.apb_pready) break;
      if (++waited > 1000) tb_fail($sformatf("APB access to 0x%04h never got PREADY", addr));
    end
    rdata  = vif.apb_prdata;
    slverr = vif.apb_pslverr;
    if (write) rm.apb_write(addr, wdata);
    @(negedge vif.clk);
    vif.apb_psel = 1'b0;
    vif.apb_penable = 1'b0;
    apb_lock = 0;
  endtask

  task apb_write(int addr, bit [31:0] wdata);
    bit [31:0] rdata;
    bit slverr;
    apb_access(1, addr, wdata, rdata, slverr);
    if (slverr) tb_fail($sformatf("APB write to 0x%04h got PSLVERR", addr));
  endtask

  task apb_read(int addr, output bit [31:0] rdata);
    bit slverr;
    apb_access(0, addr, 0, rdata, slverr);
    if (slverr) tb_fail($sformatf("APB read of 0x%04h got PSLVERR", addr));
  endtask

  task run();
    fork
      be_loop();
      axi_loop();
    join_none
  endtask
endclass

// Firmware: drains the event queue and acknowledges shutdowns
class firmware;
  virtual tb_if vif;
  back_end be;
  fw_event_t events[$];
  bit enabled;

  function new(virtual tb_if vif, back_end be);
    this.vif = vif;
    this.be  = be;
  endfunction

  task run();
    fork
      forever begin
        bit [31:0] pop;
        bit [31:0] info;
        fw_event_t ev;
        @(posedge vif.clk);
        if (!enabled || !vif.rst_n || !vif.fw_irq) continue;
        be.apb_read(16'h0024, pop);
        if (!pop[31]) continue;
        be.apb_read(16'h0028, info);
        ev.code = fw_event_code_e'(pop[3:0]);
        ev.func = pop[21:16];
        ev.info = info;
        events.push_back(ev);
        tb_info($sformatf("firmware event code %0d f%0d info 0x%0h", pop[3:0], pop[21:16], info));
        rm.fw_event(int'(ev.func), int'(pop[3:0]), info);
        if (ev.code == EV_SHUTDOWN) be.apb_write(16'h0034, 32'(ev.func));
      end
    join_none
  endtask
endclass
