// Fetch release engine. It takes one finished slot at a time whose
// predecessor in its SQ has already left, and either hands its SQEs to the
// tracker one per cycle or discards them (error, stale generation, function
// not running, read cut by bus master off) with the credits returned. Every slot ends with one fetch-done
// to the arbiter, and a slot that delivered its SQEs moves the SQ head.
// A finished slot of an express grant is released before the others, and its SQE goes to the
// tracker on a stream of its own. A normal slot that the tracker holds up is parked while an
// express slot passes, and resumes where it stopped. SQEs of one SQ never sit in both streams at
// once, so the tracker still sees each SQ in order.
// The slot's fields are registered when it is picked, with its function also one-hot, so the
// discard decision compares against every function's state at once instead of selecting it.
module bnv_fetch_rel
  import bnv_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter  int unsigned NUM_SLOT = bnv_pkg::FETCH_TAG_NUM,
    localparam int unsigned SLOT_W   = $clog2(NUM_SLOT),
    localparam int unsigned LINE_W   = 3,
    localparam int unsigned INFO_W   = 2 * QID_W + GRANT_W + HQID_W + 2 * QPTR_W
) (
    input logic clk,
    input logic rst_n,

    // Candidates and the chosen slot
    input logic rel_hold,
    input logic [NUM_SLOT-1:0] rel_cand,
    input logic [NUM_SLOT-1:0] rel_express,
    output logic [SLOT_W-1:0] rel_pick_slot,
    input logic [FUNC_W-1:0] rel_pick_func,
    input logic [QID_W-1:0] rel_pick_sqid,
    input logic [GEN_W-1:0] rel_pick_gen,
    input logic rel_pick_err,
    input logic rel_pick_cut,
    input logic rel_pick_epoch_held,
    input logic [EPOCH_W-1:0] rel_pick_epoch,
    output logic rel_finish_valid,
    output logic [SLOT_W-1:0] rel_finish_slot,
    output logic [FUNC_W-1:0] rel_finish_func,
    output logic rel_finish_discard,
    output logic rel_leave_valid,
    output logic [FUNC_W-1:0] rel_leave_func,

    // Slot information and buffer writes
    input logic info_wr_en,
    input logic [SLOT_W-1:0] info_wr_slot,
    input logic [INFO_W-1:0] info_wr_data,
    input logic buf_wr_en,
    input logic [SLOT_W+LINE_W-1:0] buf_wr_addr,
    input logic [SQE_W-1:0] buf_wr_data,

    // Consumed head update
    output logic rel_sqhd_wr_en,
    output logic [QID_W-1:0] rel_sqhd_wr_qid,
    output logic [QPTR_W-1:0] rel_sqhd_wr_value,

    // Outputs
    output logic fetch_track_sqe_valid,
    input logic fetch_track_sqe_ready,
    output sqe_msg_t fetch_track_sqe,
    output logic fetch_track_express_valid,
    input logic fetch_track_express_ready,
    output sqe_msg_t fetch_track_express,
    output logic fetch_arb_done_valid,
    input logic fetch_arb_done_ready,
    output fetch_done_t fetch_arb_done,
    output logic fetch_arb_credit_valid,
    output credit_rel_t fetch_arb_credit,
    output logic fetch_atc_rel_valid,
    output epoch_rel_t fetch_atc_rel,
    output logic fetch_life_fatal_valid,
    output logic [FUNC_W-1:0] fetch_life_fatal_func,

    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state
);

  // Three SQEs are the fewest that keep one per cycle, because the read credit also counts the
  // buffer read in flight
  localparam int unsigned SQE_FIFO_DEPTH = 3;
  // An express slot holds one SQE
  localparam int unsigned EXPRESS_FIFO_DEPTH = 2;
  // The last place of the done FIFO is kept for an express slot, so that normal slots whose SQEs
  // wait for the tracker never hold an express release back
  localparam int unsigned DONE_FIFO_DEPTH = 5;
  localparam int unsigned SQE_CNT_W = $clog2(SQE_FIFO_DEPTH + 1);
  localparam int unsigned EXPRESS_CNT_W = $clog2(EXPRESS_FIFO_DEPTH + 1);
  localparam int unsigned DONE_CNT_W = $clog2(DONE_FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    REL_IDLE   = 2'd0,
    REL_INFO   = 2'd1,
    REL_STREAM = 2'd2
  } rel_phase_e;

  typedef struct packed {
    logic [QID_W-1:0] sqid;
    logic [GRANT_W-1:0] count;
    logic [HQID_W-1:0] host_sqid;
    logic [QID_W-1:0]  cqid;
    logic [QPTR_W-1:0] head;
    logic [QPTR_W-1:0] head_next;
  } slot_info_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0] gen;
    logic [QID_W-1:0] sqid;
    logic [HQID_W-1:0] host_sqid;
    logic [QID_W-1:0] cqid;
    logic express;
    logic lane_express;
  } sqe_meta_t;

  typedef struct packed {
    logic last;
    logic [GRANT_W-1:0] count;
    logic [QPTR_W-1:0] head;
    sqe_msg_t msg;
  } sqe_entry_t;

  // Stream state of a parked normal slot
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [LINE_W-1:0] line;
    logic [FUNC_W-1:0] func;
    sqe_meta_t meta;
    logic [GRANT_W-1:0] count;
    logic [QPTR_W-1:0] head;
    logic [QPTR_W-1:0] head_next;
  } park_t;

  rel_phase_e phase_q;
  logic [SLOT_W-1:0] slot_q;
  logic [FUNC_W-1:0] rel_slot_func;
  logic [NUM_FUNC-1:0] rel_slot_func_sel;
  logic [GEN_W-1:0] rel_slot_gen;
  logic [QID_W-1:0] rel_slot_sqid;
  logic [GRANT_W-1:0] rel_slot_count;
  logic rel_slot_err;
  logic rel_slot_cut;
  logic rel_slot_epoch_held;
  logic [EPOCH_W-1:0] rel_slot_epoch;
  logic rel_slot_express;
  logic [NUM_FUNC-1:0] fn_gen_moved;
  logic [NUM_FUNC-1:0] fn_active;
  logic [SLOT_W-1:0] last_pick_q;
  logic [LINE_W-1:0] line_q;
  logic rd_pending_q;
  sqe_meta_t meta_q;
  logic [GRANT_W-1:0] meta_count_q;
  logic rd_last_q;
  logic [DONE_CNT_W-1:0] done_owed_q;
  logic discard_wait;
  sqe_entry_t sqe_push_entry;
  sqe_entry_t sqe_pop_entry;
  logic sqe_pop_valid;
  logic sqe_pop_fire;
  logic normal_pop_fire;
  logic express_pop_fire;
  logic express_pop_valid;
  sqe_entry_t normal_pop_entry;
  sqe_entry_t express_pop_entry;
  logic park_valid_q;
  park_t park_q;
  logic park_now;
  logic resume;
  logic express_waiting;
  logic lane_express;
  logic lane_room;
  logic [QID_W-1:0] rel_slot_sqid_early;
  logic [SQE_FIFO_DEPTH-1:0] normal_sqid_valid_q;
  logic [SQE_FIFO_DEPTH-1:0][QID_W-1:0] normal_sqid_q;
  logic normal_holds_sq;
  logic normal_push;
  logic [SQE_CNT_W-1:0] normal_kept;
  logic [SQE_FIFO_DEPTH-1:0] normal_sqid_valid_d;
  logic [SQE_FIFO_DEPTH-1:0][QID_W-1:0] normal_sqid_d;
  logic [QPTR_W-1:0] head_q;
  logic [QPTR_W-1:0] head_next_q;
  logic [QPTR_W-1:0] line_head;
  logic [QPTR_W-1:0] line_head_s1;

  slot_info_t info_rd;
  logic [SQE_W-1:0] buf_rd_data;

  logic pick_en;
  logic [SLOT_W-1:0] pick_slot;
  logic pick_express;
  logic [NUM_SLOT-1:0] pick_cand;
  logic discard;
  logic stale;
  logic fn_running;
  logic stream_rd_en;
  logic stream_last;
  logic finish;
  logic done_push;
  fetch_done_t done_push_data;
  logic done_direct;
  logic done_owed_inc;
  // One release at a time and the read credit keep both FIFOs from
  // overflowing, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic done_push_ready;
  logic sqe_push_ready;
  logic express_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DONE_CNT_W-1:0] done_count;
  logic [SQE_CNT_W-1:0] sqe_count;
  logic [EXPRESS_CNT_W-1:0] express_count;
  sqe_msg_t sqe_push_data;

  // Round-robin pick among finished slots, express slots first. While a slot is parked only
  // express slots are picked, and the parked slot itself stays a candidate until it is released.
  assign pick_express = |rel_express;
  assign pick_cand = pick_express ? rel_express : (park_valid_q ? '0 : rel_cand);
  assign express_waiting = pick_express && !rel_hold &&
      ((32'(done_count) + 32'(done_owed_q)) < DONE_FIFO_DEPTH);

  always_comb begin
    logic found_high;
    logic found_any;
    logic [SLOT_W-1:0] first_high;
    logic [SLOT_W-1:0] first_any;
    found_high = 1'b0;
    found_any  = 1'b0;
    first_high = '0;
    first_any  = '0;
    for (int i = NUM_SLOT - 1; i >= 0; i--) begin
      if (pick_cand[i]) begin
        found_any = 1'b1;
        first_any = SLOT_W'(i);
        if (SLOT_W'(i) > last_pick_q) begin
          found_high = 1'b1;
          first_high = SLOT_W'(i);
        end
      end
    end
    pick_slot = found_high ? first_high : first_any;
    pick_en = (phase_q == REL_IDLE) && found_any && !rel_hold &&
        ((32'(done_count) + 32'(done_owed_q)) < (pick_express ? DONE_FIFO_DEPTH :
        (DONE_FIFO_DEPTH - 1)));
  end

  // A normal slot whose lane is full and has no read in flight is parked when an express slot
  // waits, and it resumes once no express slot is left to pick. An express slot is never parked,
  // because it would stay an express candidate.
  assign park_now = (phase_q == REL_STREAM) && !meta_q.express && !stream_rd_en &&
      !rd_pending_q && !park_valid_q && express_waiting;
  assign resume = (phase_q == REL_IDLE) && park_valid_q && !pick_en;

  assign rel_pick_slot = pick_slot;

  // Fields of the picked slot. A finished slot's fields stay put until it is released.
  always_ff @(posedge clk) begin
    if (pick_en) begin
      rel_slot_func <= rel_pick_func;
      rel_slot_gen <= rel_pick_gen;
      rel_slot_err <= rel_pick_err;
      rel_slot_cut <= rel_pick_cut;
      rel_slot_epoch_held <= rel_pick_epoch_held;
      rel_slot_epoch <= rel_pick_epoch;
      rel_slot_express <= pick_express;
      rel_slot_sqid_early <= rel_pick_sqid;
      for (int f = 0; f < NUM_FUNC; f++) begin
        rel_slot_func_sel[f] <= (rel_pick_func == FUNC_W'(f));
      end
    end else if (resume) begin
      rel_slot_func <= park_q.func;
    end
  end

  // The SQ and SQE count come from the information word, which stays on the RAM output while the
  // slot is in REL_INFO
  assign rel_slot_sqid = info_rd.sqid;
  assign rel_slot_count = (phase_q == REL_INFO) ? info_rd.count : meta_count_q;

  // Discard decision
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      fn_gen_moved[f] = (life_fn_gen[f] != rel_slot_gen);
      fn_active[f] = (life_fn_state[f] == FN_RUN) || (life_fn_state[f] == FN_DRAIN);
    end
  end

  assign stale = |(rel_slot_func_sel & fn_gen_moved);
  assign fn_running = |(rel_slot_func_sel & fn_active);
  assign discard = rel_slot_err || rel_slot_cut || stale || !fn_running;

  // Stream the SQEs of one slot into the FIFO of its lane
  // The first line is read in the information cycle already. A read in flight always belongs to
  // the slot being streamed, because a phase change to another slot passes through REL_IDLE.
  // An express slot whose SQ still has SQEs in the normal FIFO takes the normal lane with its
  // flag, and the normal lane waits while the express FIFO holds anything, so that no SQ is
  // split across the two streams.
  assign lane_express = (phase_q == REL_INFO) ? (rel_slot_express && !normal_holds_sq) :
      meta_q.lane_express;
  assign lane_room = lane_express ?
      ((32'(express_count) + 32'(rd_pending_q)) < EXPRESS_FIFO_DEPTH) :
      (((32'(sqe_count) + 32'(rd_pending_q)) < SQE_FIFO_DEPTH) && (express_count == '0));
  assign stream_rd_en = ((phase_q == REL_STREAM) || ((phase_q == REL_INFO) && !discard)) &&
      lane_room;
  assign stream_last = (32'(line_q) + 1) == 32'(rel_slot_count);

  // A discarded slot waits until every streamed slot has sent its done, so
  // dones keep issue order per SQ
  assign discard_wait = (phase_q == REL_INFO) && discard && (done_owed_q != '0);
  assign done_direct = (phase_q == REL_INFO) && discard && !discard_wait;
  assign done_owed_inc = stream_rd_en && stream_last;
  assign finish = done_direct || (stream_rd_en && stream_last);
  assign rel_finish_valid = finish;
  assign rel_finish_slot = slot_q;
  assign rel_finish_func = rel_slot_func;
  assign rel_finish_discard = done_direct;

  // Streamed slots send their done when the last SQE reaches the tracker. The tracker takes at
  // most one SQE per cycle from the two lanes.
  assign normal_pop_fire = sqe_pop_valid && fetch_track_sqe_ready;
  assign express_pop_fire = express_pop_valid && fetch_track_express_ready;
  assign sqe_pop_fire = normal_pop_fire || express_pop_fire;
  assign sqe_pop_entry = express_pop_fire ? express_pop_entry : normal_pop_entry;
  assign done_push = done_direct || (sqe_pop_fire && sqe_pop_entry.last);
  assign done_push_data.sqid = done_direct ? rel_slot_sqid : sqe_pop_entry.msg.sqid;
  assign done_push_data.count = done_direct ? rel_slot_count : sqe_pop_entry.count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_owed_q <= '0;
    end else if (done_owed_inc != (sqe_pop_fire && sqe_pop_entry.last)) begin
      done_owed_q <= done_owed_inc ? done_owed_q + 1'b1 : done_owed_q - 1'b1;
    end
  end

  // Phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= REL_IDLE;
      slot_q <= '0;
      last_pick_q <= '0;
      line_q <= '0;
      rd_pending_q <= 1'b0;
      rd_last_q <= 1'b0;
      park_valid_q <= 1'b0;
    end else begin
      rd_pending_q <= stream_rd_en;
      rd_last_q <= stream_rd_en && stream_last;
      if (park_now != resume) begin
        park_valid_q <= park_now;
      end
      unique case (phase_q)
        REL_IDLE: begin
          if (pick_en) begin
            phase_q <= REL_INFO;
            slot_q <= pick_slot;
            last_pick_q <= pick_slot;
            line_q <= '0;
          end else if (resume) begin
            phase_q <= REL_STREAM;
            slot_q <= park_q.slot;
            line_q <= park_q.line;
          end
        end
        REL_INFO: begin
          if (!discard) begin
            if (stream_rd_en) begin
              line_q  <= line_q + 1'b1;
              phase_q <= stream_last ? REL_IDLE : REL_STREAM;
            end else begin
              phase_q <= REL_STREAM;
            end
          end else if (!discard_wait) begin
            phase_q <= REL_IDLE;
          end
        end
        REL_STREAM: begin
          if (stream_rd_en) begin
            line_q <= line_q + 1'b1;
            if (stream_last) begin
              phase_q <= REL_IDLE;
            end
          end else if (park_now) begin
            phase_q <= REL_IDLE;
          end
        end
        default: phase_q <= REL_IDLE;
      endcase
    end
  end

  // SQE metadata for the slot being streamed
  always_ff @(posedge clk) begin
    if (phase_q == REL_INFO) begin
      meta_q.func <= rel_slot_func;
      meta_q.gen <= rel_slot_gen;
      meta_q.sqid <= rel_slot_sqid;
      meta_q.host_sqid <= info_rd.host_sqid;
      meta_q.cqid <= info_rd.cqid;
      meta_q.express <= rel_slot_express;
      meta_q.lane_express <= lane_express;
      head_q <= info_rd.head;
      head_next_q <= info_rd.head_next;
      meta_count_q <= rel_slot_count;
    end else if (resume) begin
      meta_q <= park_q.meta;
      head_q <= park_q.head;
      head_next_q <= park_q.head_next;
      meta_count_q <= park_q.count;
    end
  end

  // Parked slot
  always_ff @(posedge clk) begin
    if (park_now) begin
      park_q.slot <= slot_q;
      park_q.line <= line_q;
      park_q.func <= rel_slot_func;
      park_q.meta <= meta_q;
      park_q.count <= meta_count_q;
      park_q.head <= head_q;
      park_q.head_next <= head_next_q;
    end
  end

  // A streamed slot leaves the busy count one cycle after the tracker takes its last SQE, when the
  // tracker's own count of the function already covers the command.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_leave_valid <= 1'b0;
      rel_leave_func  <= '0;
    end else begin
      rel_leave_valid <= sqe_pop_fire && sqe_pop_entry.last;
      if (sqe_pop_fire && sqe_pop_entry.last) begin
        rel_leave_func <= sqe_pop_entry.msg.func;
      end
    end
  end

  // Pulses to the arbiter, lifecycle and translation cache
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_arb_credit_valid <= 1'b0;
      fetch_arb_credit <= '0;
      fetch_atc_rel_valid <= 1'b0;
      fetch_atc_rel <= '0;
      fetch_life_fatal_valid <= 1'b0;
      fetch_life_fatal_func <= '0;
    end else begin
      fetch_arb_credit_valid <= done_direct;
      fetch_atc_rel_valid <= (phase_q == REL_INFO) && !discard_wait && rel_slot_epoch_held;
      fetch_life_fatal_valid <= done_direct && rel_slot_err && !stale;
      if (phase_q == REL_INFO) begin
        fetch_arb_credit.func <= rel_slot_func;
        fetch_arb_credit.admin <= (rel_slot_sqid < QID_W'(NUM_FUNC));
        fetch_arb_credit.count <= rel_slot_count;
        fetch_atc_rel.func <= rel_slot_func;
        fetch_atc_rel.epoch <= rel_slot_epoch;
        fetch_life_fatal_func <= rel_slot_func;
      end
    end
  end

  // Head past each SQE, travelling with it to the tracker. Only the last line of a slot can wrap.
  always_comb begin
    if (stream_last) begin
      line_head = (phase_q == REL_INFO) ? info_rd.head_next : head_next_q;
    end else begin
      line_head = ((phase_q == REL_INFO) ? info_rd.head : head_q) + QPTR_W'(line_q) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_rd_en) begin
      line_head_s1 <= line_head;
    end
  end

  // The consumed head moves as the tracker takes each SQE. Moving it when the slot's last SQE
  // was read out let a stalled tracker complete the slot's first commands with the old head.
  assign rel_sqhd_wr_en = sqe_pop_fire;
  assign rel_sqhd_wr_qid = sqe_pop_entry.msg.sqid;
  assign rel_sqhd_wr_value = sqe_pop_entry.head;

  // Slot information
  bnv_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .clk(clk),
      .rd_en(pick_en),
      .rd_addr(pick_slot),
      .rd_data(info_rd),
      .wr_en(info_wr_en),
      .wr_addr(info_wr_slot),
      .wr_data(info_wr_data)
  );

  // Reassembly buffer, eight lines per slot
  bnv_ram_1r1w #(
      .DEPTH(NUM_SLOT * (2 ** LINE_W)),
      .WIDTH(SQE_W)
  ) u_buf_ram (
      .clk(clk),
      .rd_en(stream_rd_en),
      .rd_addr({slot_q, line_q}),
      .rd_data(buf_rd_data),
      .wr_en(buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(buf_wr_data)
  );

  always_comb begin
    sqe_push_data.func = meta_q.func;
    sqe_push_data.gen = meta_q.gen;
    sqe_push_data.sqid = meta_q.sqid;
    sqe_push_data.host_sqid = meta_q.host_sqid;
    sqe_push_data.cqid = meta_q.cqid;
    sqe_push_data.express = meta_q.express;
    sqe_push_data.sqe = buf_rd_data;
    sqe_push_entry.last = rd_last_q;
    sqe_push_entry.count = meta_count_q;
    sqe_push_entry.head = line_head_s1;
    sqe_push_entry.msg = sqe_push_data;
  end

  bnv_fifo #(
      .DEPTH(SQE_FIFO_DEPTH),
      .WIDTH($bits(sqe_entry_t))
  ) u_sqe_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(normal_push),
      .push_ready(sqe_push_ready),
      .push_data(sqe_push_entry),
      .pop_valid(sqe_pop_valid),
      .pop_ready(fetch_track_sqe_ready),
      .pop_data(normal_pop_entry),
      .count(sqe_count)
  );

  assign fetch_track_sqe_valid = sqe_pop_valid;
  assign fetch_track_sqe = normal_pop_entry.msg;

  // SQs of the SQEs in the normal FIFO, oldest first
  assign normal_push = rd_pending_q && !meta_q.lane_express;

  always_comb begin
    normal_holds_sq = 1'b0;
    for (int i = 0; i < SQE_FIFO_DEPTH; i++) begin
      if (normal_sqid_valid_q[i] && (normal_sqid_q[i] == rel_slot_sqid_early)) begin
        normal_holds_sq = 1'b1;
      end
    end
  end

  always_comb begin
    normal_kept = sqe_count - SQE_CNT_W'(normal_pop_fire);
    normal_sqid_valid_d = normal_pop_fire ? (normal_sqid_valid_q >> 1) : normal_sqid_valid_q;
    normal_sqid_d = normal_pop_fire ? (normal_sqid_q >> QID_W) : normal_sqid_q;
    for (int i = 0; i < SQE_FIFO_DEPTH; i++) begin
      if (normal_push && (normal_kept == SQE_CNT_W'(i))) begin
        normal_sqid_valid_d[i] = 1'b1;
        normal_sqid_d[i] = meta_q.sqid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      normal_sqid_valid_q <= '0;
      normal_sqid_q <= '0;
    end else if (normal_push || normal_pop_fire) begin
      normal_sqid_valid_q <= normal_sqid_valid_d;
      normal_sqid_q <= normal_sqid_d;
    end
  end

  // Express lane
  bnv_fifo #(
      .DEPTH(EXPRESS_FIFO_DEPTH),
      .WIDTH($bits(sqe_entry_t))
  ) u_express_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(rd_pending_q && meta_q.lane_express),
      .push_ready(express_push_ready),
      .push_data(sqe_push_entry),
      .pop_valid(express_pop_valid),
      .pop_ready(fetch_track_express_ready),
      .pop_data(express_pop_entry),
      .count(express_count)
  );

  assign fetch_track_express_valid = express_pop_valid;
  assign fetch_track_express = express_pop_entry.msg;

  bnv_fifo #(
      .DEPTH(DONE_FIFO_DEPTH),
      .WIDTH($bits(fetch_done_t))
  ) u_done_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(done_push),
      .push_ready(done_push_ready),
      .push_data(done_push_data),
      .pop_valid(fetch_arb_done_valid),
      .pop_ready(fetch_arb_done_ready),
      .pop_data(fetch_arb_done),
      .count(done_count)
  );

endmodule
