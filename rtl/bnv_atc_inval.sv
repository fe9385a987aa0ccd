// Invalidation table of the translation cache.
// Invalidation requests are taken off the ATS stream at once into 32 entries. An entry is applied
// through the lookup pipeline after every earlier entry of its function and every translation
// response that arrived before it, and once its function has a free epoch. The pick is
// registered and always takes the next p0 slot. An entry is done when the epoch it closed and
// every older one have drained, and done entries complete in arrival order per function.
module bnv_atc_inval
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC  = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned RSP_CNT_W = 7
) (
    input logic clk,
    input logic rst_n,

    // New invalidation from the ATS stream
    input logic inval_push_valid,
    // Only the range size and the invalidation fields are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input ats_in_t inval_push,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RSP_CNT_W-1:0] rsp_in_count,
    input logic [RSP_CNT_W-1:0] rsp_out_count,

    // Apply through the pipeline, taken in the cycle it is offered
    output logic apply_valid,
    output logic [FUNC_W-1:0] apply_func,
    output logic [PAGE_W-1:0] apply_page,
    output logic apply_range,

    // Function state
    input logic [NUM_FUNC-1:0][EPOCH_W-1:0] epoch_cur,
    input logic [NUM_FUNC-1:0][EPOCH_W-1:0] epoch_oldest,
    input logic [NUM_FUNC-1:0] epoch_room,
    input logic [NUM_FUNC-1:0] gen_room,
    output logic [NUM_FUNC-1:0] inval_fn_range_wait,

    // Completion
    output logic ats_cpl_valid,
    input logic ats_cpl_ready,
    output ats_cpl_t ats_cpl,
    output logic inval_overflow
);

  typedef enum logic [2:0] {
    INV_FREE = 3'd0,
    INV_PEND = 3'd1,
    INV_SETTLE = 3'd2,
    INV_APPLIED = 3'd3,
    INV_DONE = 3'd4
  } inv_state_e;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [INV_W-1:0] id;
    logic [PAGE_W-1:0] page;
    logic range;
    logic [RSP_CNT_W-1:0] rsp_mark;
    logic [EPOCH_W-1:0] closed;
  } inv_entry_t;

  inv_state_e [NUM_INV-1:0] state_q;
  inv_entry_t [NUM_INV-1:0] entry_q;
  logic [NUM_INV-1:0][NUM_INV-1:0] older_q;
  logic [NUM_INV-1:0][NUM_INV-1:0] before_same_q;
  logic [NUM_INV-1:0] rsp_passed_q;

  logic [NUM_INV-1:0] used;
  logic [NUM_INV-1:0] blocking;
  logic [NUM_INV-1:0] eligible;
  logic [NUM_INV-1:0] rsp_clear;
  logic [NUM_INV-1:0] drained;
  logic [NUM_INV-1:0] done;
  logic [NUM_INV-1:0] done_first;
  logic [NUM_INV-1:0] same_func_new;
  logic push_has_room;
  logic [INV_W-1:0] push_slot;
  logic apply_pick_valid;
  logic [INV_W-1:0] apply_pick;
  logic apply_valid_q;
  logic [INV_W-1:0] apply_slot_q;
  logic done_pick_valid;
  logic [INV_W-1:0] done_pick;
  logic cpl_valid_q;
  ats_cpl_t cpl_q;
  logic cpl_load;

  // Entry conditions
  always_comb begin
    for (int i = 0; i < NUM_INV; i++) begin
      logic [EPOCH_W-1:0] f_cur;
      logic [EPOCH_W-1:0] f_old;
      f_cur = epoch_cur[entry_q[i].func];
      f_old = epoch_oldest[entry_q[i].func];
      used[i] = (state_q[i] != INV_FREE);
      blocking[i] = (state_q[i] == INV_PEND) || (state_q[i] == INV_SETTLE);
      same_func_new[i] = used[i] && (entry_q[i].func == inval_push.func);
      // The narrow response count keeps running while the entry waits, so the flag holds the
      // result from the cycle the count meets the mark
      rsp_clear[i] = rsp_passed_q[i] || (entry_q[i].rsp_mark == rsp_out_count);
      // The entry in the pick register is applied in this cycle and is not picked again
      eligible[i] = (state_q[i] == INV_PEND) && !(|(before_same_q[i] & blocking)) &&
          !(apply_valid_q && (apply_slot_q == INV_W'(i))) && rsp_clear[i] &&
          epoch_room[entry_q[i].func] && (!entry_q[i].range || gen_room[entry_q[i].func]);
      // The closed epoch has retired once it is outside the window from the oldest to the
      // current. Later invalidations can take the ring round to the same number, so the result
      // is kept in the state.
      drained[i] = (state_q[i] == INV_APPLIED) &&
          (EPOCH_W'(entry_q[i].closed - f_old) >= EPOCH_W'(f_cur - f_old));
      done[i] = (state_q[i] == INV_DONE);
      done_first[i] = done[i] && !(|(before_same_q[i] & used));
    end
  end

  always_comb begin
    inval_fn_range_wait = '0;
    for (int i = 0; i < NUM_INV; i++) begin
      if ((state_q[i] == INV_PEND) && entry_q[i].range) begin
        inval_fn_range_wait[entry_q[i].func] = 1'b1;
      end
    end
  end

  // Free entry for a new invalidation
  always_comb begin
    push_has_room = 1'b0;
    push_slot = '0;
    for (int i = NUM_INV - 1; i >= 0; i--) begin
      if (!used[i]) begin
        push_has_room = 1'b1;
        push_slot = INV_W'(i);
      end
    end
  end

  assign inval_overflow = inval_push_valid && !push_has_room;

  // Oldest eligible entry goes first, and so does the oldest done entry that has no open
  // entry of its function ahead of it
  always_comb begin
    apply_pick_valid = 1'b0;
    apply_pick = '0;
    done_pick_valid = 1'b0;
    done_pick = '0;
    for (int i = 0; i < NUM_INV; i++) begin
      if (eligible[i] && !(|(older_q[i] & eligible))) begin
        apply_pick_valid = 1'b1;
        apply_pick = INV_W'(i);
      end
      if (done_first[i] && !(|(older_q[i] & done_first))) begin
        done_pick_valid = 1'b1;
        done_pick = INV_W'(i);
      end
    end
  end

  // Pick register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid_q <= 1'b0;
    end else begin
      apply_valid_q <= apply_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_pick_valid) begin
      apply_slot_q <= apply_pick;
      apply_func <= entry_q[apply_pick].func;
      apply_page <= entry_q[apply_pick].page;
      apply_range <= entry_q[apply_pick].range;
    end
  end

  assign apply_valid = apply_valid_q;

  assign cpl_load = (!cpl_valid_q || ats_cpl_ready) && done_pick_valid;

  // Entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {NUM_INV{INV_FREE}};
      older_q <= '0;
      before_same_q <= '0;
      rsp_passed_q <= '0;
    end else begin
      for (int i = 0; i < NUM_INV; i++) begin
        if (state_q[i] == INV_SETTLE) begin
          state_q[i] <= INV_APPLIED;
        end
        if (drained[i]) begin
          state_q[i] <= INV_DONE;
        end
        if (state_q[i] == INV_PEND) begin
          rsp_passed_q[i] <= rsp_clear[i];
        end
      end
      if (apply_valid_q) begin
        state_q[apply_slot_q] <= INV_SETTLE;
      end
      if (cpl_load) begin
        state_q[done_pick] <= INV_FREE;
      end
      if (inval_push_valid && push_has_room) begin
        state_q[push_slot] <= INV_PEND;
        older_q[push_slot] <= used;
        before_same_q[push_slot] <= same_func_new;
        rsp_passed_q[push_slot] <= (rsp_in_count == rsp_out_count);
        for (int i = 0; i < NUM_INV; i++) begin
          older_q[i][push_slot] <= 1'b0;
          before_same_q[i][push_slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (inval_push_valid && push_has_room) begin
      entry_q[push_slot] <= '{
          func: inval_push.func,
          id: inval_push.id,
          page: inval_push.page,
          range: (inval_push.range_log2 != '0),
          rsp_mark: rsp_in_count,
          closed: '0
      };
    end
    if (apply_valid_q) begin
      entry_q[apply_slot_q].closed <= epoch_cur[apply_func];
    end
  end

  // Completion register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
    end else if (!cpl_valid_q || ats_cpl_ready) begin
      cpl_valid_q <= done_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_load) begin
      cpl_q <= '{func: entry_q[done_pick].func, id: entry_q[done_pick].id};
    end
  end

  assign ats_cpl_valid = cpl_valid_q;
  assign ats_cpl = cpl_q;

endmodule
