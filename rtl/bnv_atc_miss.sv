// Miss handling of the translation cache.
// Every client request id owns one waiter entry, so a lookup is always accepted and never waits
// for a shared entry. A miss joins the MSHR of its (function, page) or allocates one while its
// function holds fewer than MSHR_FN_CAP MSHRs, and otherwise parks in its own waiter entry until
// the function has room again, when it is replayed through the lookup pipeline. ATS responses are
// registered with their MSHR fields and answered in the next cycle, one per cycle, on the cache's
// own fill port: each counts its good translations in the current epoch and marks its waiters,
// which leave one per cycle on their client's response port.
// A function in reset or with bus mastering off sends nothing. Its misses fail at once, its
// parked misses replay to fail, and its unsent MSHRs are answered as failed in a free cycle.
module bnv_atc_miss
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_CLIENT = 4,
    parameter int unsigned CLIENT_W = 2,
    parameter int unsigned ID_W = 6,
    parameter int unsigned SET_W = 7,
    parameter int unsigned MSHR_FN_CAP = 8,
    parameter int unsigned RSP_CNT_W = 7,
    localparam int unsigned RANGE_W = 6,
    localparam int unsigned NUM_ID = 1 << ID_W,
    localparam int unsigned NUM_WAITER = NUM_CLIENT * NUM_ID,
    localparam int unsigned WAITER_W = CLIENT_W + ID_W,
    localparam int unsigned WCOUNT_W = WAITER_W + 1,
    localparam int unsigned MFREE_W = $clog2(NUM_MSHR + 1),
    localparam int unsigned FN_MSHR_W = $clog2(MSHR_FN_CAP + 1)
) (
    input logic clk,
    input logic rst_n,

    // Lookup in p1; a hit or pass-through is delivered by p1 itself
    input logic look_valid,
    input logic look_replay,
    input logic look_hit,
    input logic [FUNC_W-1:0] look_func,
    input logic [PAGE_W-1:0] look_page,
    input logic look_write,
    input logic [ID_W-1:0] look_id,
    input logic [CLIENT_W-1:0] look_client,
    input logic [SET_W-1:0] look_set,
    output logic miss_answer,
    output logic [PAGE_W-1:0] miss_answer_xpage,
    output logic miss_answer_ok,

    // Replay of a parked miss into p0
    output logic replay_valid,
    output logic replay_urgent,
    output logic [CLIENT_W-1:0] replay_client,
    output atc_req_t replay_req,
    input logic replay_take,

    // Invalidation arrived on ats_in, or function flushed
    input logic inval_arrive,
    input logic [NUM_FUNC-1:0] flush_fn,
    input logic [NUM_FUNC-1:0] fn_blocked,
    input logic [NUM_FUNC-1:0][EPOCH_W-1:0] epoch_cur,

    // Fill and epoch count from a response, both in the cycle it is answered
    output logic fill_valid,
    output logic [FUNC_W-1:0] fill_func,
    output logic [PAGE_W-1:0] fill_page,
    output logic [SET_W-1:0] fill_set,
    output logic fill_read_ok,
    output logic fill_write_ok,
    output logic [PAGE_W-1:0] fill_xpage,
    output logic bind_valid,
    output logic [FUNC_W-1:0] bind_func,
    output logic [WCOUNT_W-1:0] bind_count,

    // Waiter delivery, to any client but the one whose lookup is in p1
    input logic deliver_busy,
    input logic [CLIENT_W-1:0] deliver_client,
    output logic wait_deliver_valid,
    output logic [CLIENT_W-1:0] wait_deliver_client,
    output atc_rsp_t wait_deliver_rsp,
    output logic [NUM_CLIENT-1:0] wait_ready_client,

    // ATS port
    output logic ats_req_valid,
    input logic ats_req_ready,
    output ats_req_t ats_req,
    input logic rsp_push,
    // The MSHR holds the function of a response, and an invalidation needs no status
    /* verilator lint_off UNUSEDSIGNAL */
    input ats_in_t ats_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [RSP_CNT_W-1:0] rsp_in_count,
    output logic [RSP_CNT_W-1:0] rsp_out_count,

    output logic [NUM_FUNC-1:0] miss_fn_busy
);

  localparam int unsigned REPLAY_WAIT = 4;
  localparam int unsigned AGE_W = 3;

  typedef enum logic [1:0] {
    MSHR_FREE  = 2'd0,
    MSHR_ALLOC = 2'd1,
    MSHR_SENT  = 2'd2,
    MSHR_DONE  = 2'd3
  } mshr_state_e;

  typedef enum logic [2:0] {
    W_FREE   = 3'd0,
    W_PARK   = 3'd1,
    W_REPLAY = 3'd2,
    W_WAIT   = 3'd3,
    W_READY  = 3'd4
  } waiter_state_e;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [PAGE_W-1:0] page;
    logic [SET_W-1:0] set;
    logic write;
    logic closed;
    logic ok_read;
    logic ok_write;
    logic [PAGE_W-1:0] xpage;
    logic [EPOCH_W-1:0] epoch;
  } mshr_t;

  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic [FUNC_W-1:0] func;
    logic write;
  } waiter_t;

  typedef struct packed {
    logic [MSHR_W-1:0] id;
    logic ok_read;
    logic ok_write;
    logic [PAGE_W-1:0] xpage;
    logic [FUNC_W-1:0] func;
    logic [PAGE_W-1:0] page;
    logic [SET_W-1:0] set;
  } rsp_t;

  // MSHRs
  mshr_state_e [NUM_MSHR-1:0] mshr_state_q;
  mshr_t [NUM_MSHR-1:0] mshr_q;
  logic [NUM_MSHR-1:0][FUNC_W-1:0] mshr_func;
  logic [NUM_MSHR-1:0][WCOUNT_W-1:0] mshr_waiters_q;
  logic [NUM_MSHR-1:0][WCOUNT_W-1:0] mshr_readers_q;
  logic [MFREE_W-1:0] mshr_free_q;
  logic [NUM_FUNC-1:0][FN_MSHR_W-1:0] fn_mshr_q;
  logic [NUM_FUNC-1:0][WAITER_W:0] fn_park_q;
  logic [NUM_FUNC-1:0] fn_room;
  logic [MSHR_W-1:0] mshr_alloc_idx;
  logic [NUM_MSHR-1:0] mshr_match;
  logic close_valid_q;
  logic [FUNC_W-1:0] close_func_q;
  logic [PAGE_W-1:0] close_page_q;
  logic [RANGE_W-1:0] close_range_log2_q;
  logic [PAGE_W-1:0] close_mask;
  logic [NUM_MSHR-1:0] close_taken;
  logic [NUM_MSHR-1:0] close_hit;
  logic [MSHR_W-1:0] mshr_match_idx;
  logic mshr_hit;
  logic mshr_done_hit;
  logic rsp_match;
  logic rsp_hit;
  logic look_miss;
  logic need_wait;
  logic look_room;
  logic mshr_add;
  logic attach;
  logic park;
  logic [WAITER_W-1:0] look_idx;

  // Waiters, one per client request id
  waiter_state_e [NUM_WAITER-1:0] waiter_state_q;
  waiter_t [NUM_WAITER-1:0] waiter_q;
  logic [NUM_WAITER-1:0] waiter_ready;
  logic [NUM_CLIENT-1:0][ID_W-1:0] cand_id;
  logic [NUM_CLIENT-1:0][MSHR_W-1:0] cand_mshr;
  logic [NUM_CLIENT-1:0] cand_write;
  logic [NUM_CLIENT-1:0] cand_open;
  logic [CLIENT_W-1:0] wdel_rr_q;
  logic [CLIENT_W-1:0] wdel_client;
  logic wdel_valid;
  logic [WAITER_W-1:0] wdel_idx;
  logic [MSHR_W-1:0] wdel_mshr;
  logic wdel_write;
  logic wdel_last;

  // Replays
  logic [NUM_FUNC-1:0] fn_replay_q;
  logic [NUM_FUNC-1:0] fn_replay_upper;
  logic replay_fn_valid_q;
  logic [FUNC_W-1:0] replay_fn_q;
  logic [FUNC_W-1:0] replay_fn_next;
  logic replay_fn_step;
  logic [NUM_WAITER-1:0] replay_cand;
  logic [NUM_WAITER-1:0] replay_cand_high;
  logic [WAITER_W-1:0] replay_ptr_q;
  logic replay_high_valid;
  logic [WAITER_W-1:0] replay_high;
  logic replay_pick_valid;
  logic [WAITER_W-1:0] replay_pick;
  logic replay_load;
  logic replay_valid_q;
  logic [WAITER_W-1:0] replay_idx_q;
  logic [PAGE_W-1:0] replay_page;
  logic [AGE_W-1:0] replay_age_q;

  // ATS requests
  logic areq_valid_q;
  ats_req_t areq_q;
  logic areq_load;
  logic areq_pick_valid;
  logic [MSHR_W-1:0] areq_pick;
  logic drop_pick_valid;
  logic [MSHR_W-1:0] drop_pick;
  logic drop_valid;
  logic ans_valid;
  logic [MSHR_W-1:0] ans_idx;
  logic look_blocked;
  logic blocked_answer;

  // ATS responses
  logic rsp_valid_q;
  rsp_t rsp_q;
  logic rsp_valid;
  logic rsp_closed;
  logic rsp_fill;
  logic in_status_ok;
  logic [RSP_CNT_W-1:0] rsp_in_count_q;
  logic [RSP_CNT_W-1:0] rsp_out_count_q;
  logic [MSHR_W-1:0] rsp_idx;
  logic rsp_ok_read;
  logic rsp_ok_write;

  assign look_idx = {look_client, look_id};

  // MSHR match; the entry answered in this very cycle is left out, so a new waiter is never
  // added behind a response that has already marked its waiters
  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      mshr_match[m] = (mshr_state_q[m] != MSHR_FREE) && !mshr_q[m].closed &&
          (mshr_q[m].func == look_func) && (mshr_q[m].page == look_page) &&
          !(rsp_valid && (rsp_idx == MSHR_W'(m)));
    end
    mshr_match_idx = '0;
    for (int m = NUM_MSHR - 1; m >= 0; m--) begin
      if (mshr_match[m]) begin
        mshr_match_idx = MSHR_W'(m);
      end
    end
  end

  // Room per function
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      fn_room[f] = (fn_mshr_q[f] < FN_MSHR_W'(MSHR_FN_CAP)) && (mshr_free_q != '0);
    end
  end

  // Miss outcome: answered from an MSHR, attached to one, or parked
  assign look_miss = look_valid && !look_hit;
  assign rsp_match = rsp_valid && !rsp_closed && (rsp_q.func == look_func) &&
      (rsp_q.page == look_page);
  assign rsp_hit = look_miss && rsp_match;
  assign mshr_hit = look_miss && !rsp_match && (|mshr_match);
  assign mshr_done_hit = mshr_hit && (mshr_state_q[mshr_match_idx] == MSHR_DONE);
  assign look_blocked = fn_blocked[look_func];
  assign blocked_answer = look_miss && look_blocked && !rsp_hit && !mshr_done_hit;
  assign miss_answer = rsp_hit || mshr_done_hit || blocked_answer;
  assign need_wait = look_miss && !rsp_hit && !mshr_done_hit && !look_blocked;
  // A new miss queues behind its function's parked ones
  assign look_room = fn_room[look_func] && (look_replay || (fn_park_q[look_func] == '0));
  assign mshr_add = need_wait && !mshr_hit && look_room;
  assign attach = need_wait && (mshr_hit || look_room);
  assign park = need_wait && !mshr_hit && !look_room;

  // The answer of a done MSHR is taken one-hot from the match, which keeps the index encoder
  // out of the delivery path
  always_comb begin
    miss_answer_xpage = '0;
    miss_answer_ok = 1'b0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (mshr_match[m]) begin
        miss_answer_xpage = miss_answer_xpage | mshr_q[m].xpage;
        miss_answer_ok = miss_answer_ok |
            (look_write ? mshr_q[m].ok_write : mshr_q[m].ok_read);
      end
    end
    if (rsp_hit) begin
      miss_answer_xpage = rsp_q.xpage;
      miss_answer_ok = look_write ? rsp_ok_write : rsp_ok_read;
    end else if (blocked_answer) begin
      miss_answer_ok = 1'b0;
    end
  end

  // Free MSHR
  always_comb begin
    mshr_alloc_idx = '0;
    for (int m = NUM_MSHR - 1; m >= 0; m--) begin
      if (mshr_state_q[m] == MSHR_FREE) begin
        mshr_alloc_idx = MSHR_W'(m);
      end
    end
  end

  // ATS responses, registered with the fields of their MSHR. The MSHR of a sent request keeps
  // its function, page and set until it is answered, so only the closed flag is read live.
  assign in_status_ok = (ats_in.status == ATS_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_push;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_push) begin
      rsp_q <= '{
          id: ats_in.id,
          ok_read: in_status_ok && ats_in.read_ok,
          ok_write: in_status_ok && ats_in.write_ok,
          xpage: ats_in.page,
          func: mshr_q[ats_in.id].func,
          page: mshr_q[ats_in.id].page,
          set: mshr_q[ats_in.id].set
      };
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_idx = rsp_q.id;
  assign rsp_closed = mshr_q[rsp_idx].closed;
  assign rsp_ok_read = rsp_q.ok_read;
  assign rsp_ok_write = rsp_q.ok_write;
  assign bind_valid = rsp_valid;
  assign bind_func = rsp_q.func;
  assign bind_count = (rsp_ok_read ? mshr_readers_q[rsp_idx] : '0) +
      (rsp_ok_write ? (mshr_waiters_q[rsp_idx] - mshr_readers_q[rsp_idx]) : '0);

  // Fill unless an invalidation or flush closed the MSHR in the meantime
  assign rsp_fill = (rsp_ok_read || rsp_ok_write) && !rsp_closed;
  assign fill_valid = rsp_valid && rsp_fill;
  assign fill_func = rsp_q.func;
  assign fill_page = rsp_q.page;
  assign fill_set = rsp_q.set;
  assign fill_read_ok = rsp_ok_read;
  assign fill_write_ok = rsp_ok_write;
  assign fill_xpage = rsp_q.xpage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_in_count_q  <= '0;
      rsp_out_count_q <= '0;
    end else begin
      if (rsp_push) begin
        rsp_in_count_q <= rsp_in_count_q + 1'b1;
      end
      if (rsp_valid) begin
        rsp_out_count_q <= rsp_out_count_q + 1'b1;
      end
    end
  end

  assign rsp_in_count  = rsp_in_count_q;
  assign rsp_out_count = rsp_out_count_q;

  // Waiter delivery, from flops alone. A client whose lookup is in p1 is left out whether or not
  // the lookup delivers, because waiting for the compare made this the slowest path of the cache.
  always_comb begin
    for (int i = 0; i < NUM_WAITER; i++) begin
      waiter_ready[i] = (waiter_state_q[i] == W_READY);
    end
    for (int c = 0; c < NUM_CLIENT; c++) begin
      wait_ready_client[c] = |waiter_ready[c*NUM_ID+:NUM_ID];
      cand_id[c] = '0;
      for (int i = NUM_ID - 1; i >= 0; i--) begin
        if (waiter_ready[c*NUM_ID+i]) begin
          cand_id[c] = ID_W'(i);
        end
      end
      cand_mshr[c]  = waiter_q[c*NUM_ID+int'(cand_id[c])].mshr;
      cand_write[c] = waiter_q[c*NUM_ID+int'(cand_id[c])].write;
      cand_open[c]  = wait_ready_client[c] && !(deliver_busy && (deliver_client == CLIENT_W'(c)));
    end
    wdel_valid  = 1'b0;
    wdel_client = '0;
    for (int k = NUM_CLIENT; k >= 1; k--) begin
      if (cand_open[CLIENT_W'(wdel_rr_q+CLIENT_W'(k))]) begin
        wdel_valid  = 1'b1;
        wdel_client = CLIENT_W'(wdel_rr_q + CLIENT_W'(k));
      end
    end
    wdel_idx   = {wdel_client, cand_id[wdel_client]};
    wdel_mshr  = cand_mshr[wdel_client];
    wdel_write = cand_write[wdel_client];
    wdel_last  = (mshr_waiters_q[wdel_mshr] == WCOUNT_W'(1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdel_rr_q <= '0;
    end else if (wdel_valid) begin
      wdel_rr_q <= wdel_client;
    end
  end

  // Replay pick: first a function with parked misses and room again, round robin, then one of
  // its parked misses, round robin over the entries so its oldest are not passed over for ever.
  // Room is a cycle old and the function two, which keeps the function selects out of the pick.
  // A replay that finds no room parks again.
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      fn_replay_upper[f] = fn_replay_q[f] && (FUNC_W'(f) > replay_fn_q);
    end
    replay_fn_next = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (fn_replay_q[f]) begin
        replay_fn_next = FUNC_W'(f);
      end
    end
    if (|fn_replay_upper) begin
      for (int f = NUM_FUNC - 1; f >= 0; f--) begin
        if (fn_replay_upper[f]) begin
          replay_fn_next = FUNC_W'(f);
        end
      end
    end
  end

  assign replay_fn_step = !replay_fn_valid_q || replay_load || !replay_pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_replay_q <= '0;
      replay_fn_valid_q <= 1'b0;
      replay_fn_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        fn_replay_q[f] <= (fn_room[f] || fn_blocked[f]) && (fn_park_q[f] != '0);
      end
      if (replay_fn_step) begin
        replay_fn_valid_q <= |fn_replay_q;
        if (|fn_replay_q) begin
          replay_fn_q <= replay_fn_next;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_WAITER; i++) begin
      replay_cand[i] = (waiter_state_q[i] == W_PARK) && replay_fn_valid_q &&
          (waiter_q[i].func == replay_fn_q);
      replay_cand_high[i] = replay_cand[i] && (WAITER_W'(i) >= replay_ptr_q);
    end
    replay_pick_valid = 1'b0;
    replay_pick = '0;
    replay_high_valid = 1'b0;
    replay_high = '0;
    for (int i = NUM_WAITER - 1; i >= 0; i--) begin
      if (replay_cand[i]) begin
        replay_pick_valid = 1'b1;
        replay_pick = WAITER_W'(i);
      end
      if (replay_cand_high[i]) begin
        replay_high_valid = 1'b1;
        replay_high = WAITER_W'(i);
      end
    end
    if (replay_high_valid) begin
      replay_pick = replay_high;
    end
  end

  assign replay_load = replay_pick_valid && (!replay_valid_q || replay_take);

  bnv_ram_1r1w #(
      .DEPTH(NUM_WAITER),
      .WIDTH(PAGE_W)
  ) u_park_ram (
      .clk(clk),
      .rd_en(replay_load),
      .rd_addr(replay_pick),
      .rd_data(replay_page),
      .wr_en(park && !look_replay),
      .wr_addr(look_idx),
      .wr_data(look_page)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= 1'b0;
      replay_idx_q   <= '0;
      replay_age_q   <= '0;
      replay_ptr_q   <= '0;
    end else begin
      if (replay_load) begin
        replay_valid_q <= 1'b1;
        replay_idx_q   <= replay_pick;
        replay_ptr_q   <= replay_pick + 1'b1;
        replay_age_q   <= '0;
      end else if (replay_take) begin
        replay_valid_q <= 1'b0;
      end else if (replay_valid_q && (replay_age_q != AGE_W'(REPLAY_WAIT))) begin
        replay_age_q <= replay_age_q + 1'b1;
      end
    end
  end

  // A replay yields to client lookups for a few cycles, then takes the next free slot
  assign replay_valid = replay_valid_q;
  assign replay_urgent = (replay_age_q == AGE_W'(REPLAY_WAIT));
  assign replay_client = CLIENT_W'(replay_idx_q >> ID_W);
  assign replay_req = '{
          func: waiter_q[replay_idx_q].func,
          gen: '0,
          page: replay_page,
          write: waiter_q[replay_idx_q].write,
          id: ATC_REQ_ID_W'(replay_idx_q[ID_W-1:0])
      };

  // Waiter and MSHR state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_state_q <= {NUM_MSHR{MSHR_FREE}};
      mshr_waiters_q <= '0;
      mshr_readers_q <= '0;
      mshr_free_q <= MFREE_W'(NUM_MSHR);
      fn_mshr_q <= '0;
      fn_park_q <= '0;
      waiter_state_q <= {NUM_WAITER{W_FREE}};
    end else begin
      // Response or drop marks the waiters of its MSHR
      if (ans_valid) begin
        mshr_state_q[ans_idx] <= MSHR_DONE;
        for (int i = 0; i < NUM_WAITER; i++) begin
          if ((waiter_state_q[i] == W_WAIT) && (waiter_q[i].mshr == ans_idx)) begin
            waiter_state_q[i] <= W_READY;
          end
        end
      end

      // Waiter delivered; its MSHR goes when the last one has left
      if (wdel_valid) begin
        waiter_state_q[wdel_idx]  <= W_FREE;
        mshr_waiters_q[wdel_mshr] <= mshr_waiters_q[wdel_mshr] - 1'b1;
        if (!wdel_write) begin
          mshr_readers_q[wdel_mshr] <= mshr_readers_q[wdel_mshr] - 1'b1;
        end
        if (wdel_last) begin
          mshr_state_q[wdel_mshr] <= MSHR_FREE;
        end
      end

      // Request sent
      if (areq_load) begin
        mshr_state_q[areq_pick] <= MSHR_SENT;
      end

      // Replay leaves its parked state
      if (replay_load) begin
        waiter_state_q[replay_pick] <= W_REPLAY;
      end

      // Lookup outcome for its waiter
      if (look_valid && look_replay && !need_wait) begin
        waiter_state_q[look_idx] <= W_FREE;
      end
      if (attach) begin
        waiter_state_q[look_idx] <= W_WAIT;
        if (mshr_hit) begin
          mshr_waiters_q[mshr_match_idx] <= mshr_waiters_q[mshr_match_idx] + 1'b1;
          if (!look_write) begin
            mshr_readers_q[mshr_match_idx] <= mshr_readers_q[mshr_match_idx] + 1'b1;
          end
        end else begin
          mshr_state_q[mshr_alloc_idx]   <= MSHR_ALLOC;
          mshr_waiters_q[mshr_alloc_idx] <= WCOUNT_W'(1);
          mshr_readers_q[mshr_alloc_idx] <= WCOUNT_W'(!look_write);
        end
      end
      if (park) begin
        waiter_state_q[look_idx] <= W_PARK;
      end

      // Counters
      mshr_free_q <= mshr_free_q - MFREE_W'(mshr_add) + MFREE_W'(wdel_valid && wdel_last);
      for (int f = 0; f < NUM_FUNC; f++) begin
        fn_mshr_q[f] <= fn_mshr_q[f] +
            FN_MSHR_W'(mshr_add && (look_func == FUNC_W'(f))) -
            FN_MSHR_W'(wdel_valid && wdel_last && (mshr_q[wdel_mshr].func == FUNC_W'(f)));
        fn_park_q[f] <= fn_park_q[f] +
            (WAITER_W + 1)'(park && !look_replay && (look_func == FUNC_W'(f))) -
            (WAITER_W + 1)'(look_valid && look_replay && !park && (look_func == FUNC_W'(f)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (look_valid && (attach || park)) begin
      waiter_q[look_idx] <= '{
          mshr: mshr_hit ? mshr_match_idx : mshr_alloc_idx,
          func: look_func,
          write: look_write
      };
    end
  end

  always_ff @(posedge clk) begin
    if (mshr_hit && attach && look_write) begin
      mshr_q[mshr_match_idx].write <= 1'b1;
    end
    if (mshr_add) begin
      mshr_q[mshr_alloc_idx] <= '{
          func: look_func,
          page: look_page,
          set: look_set,
          write: look_write,
          closed: 1'b0,
          ok_read: 1'b0,
          ok_write: 1'b0,
          xpage: '0,
          epoch: '0
      };
    end
    if (rsp_valid) begin
      mshr_q[rsp_idx].ok_read <= rsp_ok_read;
      mshr_q[rsp_idx].ok_write <= rsp_ok_write;
      mshr_q[rsp_idx].xpage <= rsp_q.xpage;
      mshr_q[rsp_idx].epoch <= epoch_cur[rsp_q.func];
    end else if (drop_valid) begin
      mshr_q[drop_pick].closed <= 1'b1;
      mshr_q[drop_pick].ok_read <= 1'b0;
      mshr_q[drop_pick].ok_write <= 1'b0;
    end
    // Invalidations close the MSHRs of their pages, and flushes every MSHR of the function. A
    // closed MSHR takes no more merges and does not fill.
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (close_hit[m] || flush_fn[mshr_q[m].func]) begin
        mshr_q[m].closed <= 1'b1;
      end
    end
  end

  // Invalidation arrival
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= inval_arrive;
    end
  end

  always_ff @(posedge clk) begin
    if (inval_arrive) begin
      close_func_q <= ats_in.func;
      close_page_q <= ats_in.page;
      close_range_log2_q <= ats_in.range_log2;
    end
  end

  // An invalidation closes only the MSHRs whose request the agent had taken by the cycle it
  // arrived, because a request taken later is answered with the new mapping. We compare one
  // cycle after arrival, so a request still in the request register was taken after it.
  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      close_taken[m] = (mshr_state_q[m] == MSHR_DONE) ||
          ((mshr_state_q[m] == MSHR_SENT) && !(areq_valid_q && (areq_q.id == MSHR_W'(m))));
    end
  end

  // The range is the aligned block of 2^range_log2 pages that holds the page, and every page of
  // the function from 52 on
  always_comb begin
    for (int b = 0; b < PAGE_W; b++) begin
      close_mask[b] = (RANGE_W'(b) >= close_range_log2_q);
    end
    for (int m = 0; m < NUM_MSHR; m++) begin
      close_hit[m] = close_valid_q && close_taken[m] && (mshr_q[m].func == close_func_q) &&
          (((mshr_q[m].page ^ close_page_q) & close_mask) == '0);
    end
  end

  // ATS request register, and unsent MSHRs of blocked functions
  always_comb begin
    areq_pick_valid = 1'b0;
    areq_pick = '0;
    drop_pick_valid = 1'b0;
    drop_pick = '0;
    for (int m = NUM_MSHR - 1; m >= 0; m--) begin
      if (mshr_state_q[m] == MSHR_ALLOC) begin
        if (fn_blocked[mshr_func[m]]) begin
          drop_pick_valid = 1'b1;
          drop_pick = MSHR_W'(m);
        end else begin
          areq_pick_valid = 1'b1;
          areq_pick = MSHR_W'(m);
        end
      end
    end
  end

  // A drop answers its waiters like a failed response, in a cycle without a response
  assign drop_valid = drop_pick_valid && !rsp_valid;
  assign ans_valid = rsp_valid || drop_valid;
  assign ans_idx = rsp_valid ? rsp_idx : drop_pick;

  assign areq_load = (!areq_valid_q || ats_req_ready) && areq_pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      areq_valid_q <= 1'b0;
    end else if (!areq_valid_q || ats_req_ready) begin
      areq_valid_q <= areq_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (areq_load) begin
      areq_q <= '{
          func: mshr_q[areq_pick].func,
          page: mshr_q[areq_pick].page,
          write: mshr_q[areq_pick].write,
          id: areq_pick
      };
    end
  end

  assign ats_req_valid = areq_valid_q;
  assign ats_req = areq_q;

  // Waiter delivery
  assign wait_deliver_valid = wdel_valid;
  assign wait_deliver_client = wdel_client;
  assign wait_deliver_rsp = '{
          id: ATC_REQ_ID_W'(wdel_idx[ID_W-1:0]),
          page: mshr_q[wdel_mshr].xpage,
          at: 1'b1,
          ok: wdel_write ? mshr_q[wdel_mshr].ok_write : mshr_q[wdel_mshr].ok_read,
          epoch: mshr_q[wdel_mshr].epoch
      };

  always_comb begin
    for (int m = 0; m < NUM_MSHR; m++) begin
      mshr_func[m] = mshr_q[m].func;
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      miss_fn_busy[f] = (fn_park_q[f] != '0);
    end
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (mshr_state_q[m] != MSHR_FREE) begin
        miss_fn_busy[mshr_func[m]] = 1'b1;
      end
    end
  end

endmodule
