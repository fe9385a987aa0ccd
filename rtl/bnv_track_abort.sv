// Tracker abort scopes. Each function has one scope and one SQ scope is kept
// for SQ deletion. A scope sends ABORT to the back end, waits for the matching
// ABORT_ACK and then for one full sweep lap that finds none of its entries
// still waiting on a transfer, and reports done. Function scopes acknowledged
// in the middle of a lap start counting at the next lap boundary. The SQ scope
// instead arms a sweep mark at its own tag when acknowledged, so deletions
// that follow each other take one lap each instead of two.
module bnv_track_abort
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC
) (
    input logic clk,
    input logic rst_n,

    // Requests
    input logic life_track_abort_valid,
    input logic [FUNC_W-1:0] life_track_abort_func,
    input logic qctx_track_sqabort_valid,
    input logic [QID_W-1:0] qctx_track_sqabort_sqid,

    // ABORT message toward the back-end arbiter
    output logic abort_msg_valid,
    input logic abort_msg_ready,
    output be_cmd_t abort_msg,

    // Scope state for the entry pipeline
    output logic [NUM_FUNC-1:0] abort_fn_active,
    output logic [NUM_FUNC-1:0] abort_fn_acked,
    output logic abort_sq_active,
    output logic abort_sq_acked,
    output logic [QID_W-1:0] abort_sq_sqid,

    // Events from the entry pipeline
    input logic abort_ack_valid,
    input logic [ABORT_SEQ_W-1:0] abort_ack_seq,
    input logic abort_lap_end,
    input logic abort_sq_mark,
    output logic abort_sq_mark_arm,
    input logic abort_fn_unclean_valid,
    input logic [FUNC_W-1:0] abort_fn_unclean_func,
    input logic abort_sq_unclean,

    // Done pulses
    output logic track_life_abort_done_valid,
    output logic [FUNC_W-1:0] track_life_abort_done_func,
    output logic track_qctx_sqabort_done_valid,

    // Only the pool ranges are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    SCOPE_IDLE   = 3'd0,
    SCOPE_DECODE = 3'd1,
    SCOPE_SEND   = 3'd2,
    SCOPE_WAIT   = 3'd3,
    SCOPE_ACKED  = 3'd4,
    SCOPE_LAP    = 3'd5
  } scope_state_e;

  scope_state_e [NUM_FUNC-1:0] fn_state_q;
  scope_state_e [NUM_FUNC-1:0] fn_state_d;
  logic [NUM_FUNC-1:0] fn_clean_q;
  logic [NUM_FUNC-1:0] fn_clean_d;
  logic [NUM_FUNC-1:0][ABORT_SEQ_W-1:0] fn_seq_q;
  logic [NUM_FUNC-1:0] fn_done_pend_q;
  logic [NUM_FUNC-1:0] fn_done_pend_d;

  scope_state_e sq_state_q;
  logic sq_clean_q;
  logic [QID_W-1:0] sq_sqid_q;
  logic [FUNC_W-1:0] sq_func_q;
  logic [HQID_W-1:0] sq_host_q;
  logic [ABORT_SEQ_W-1:0] sq_seq_q;
  logic [NUM_FUNC-1:0] sq_match_q;
  logic sq_settled_q;
  logic [QID_W-1:0] sq_pool_index;
  logic [FUNC_W-1:0] sq_match_func;

  logic [ABORT_SEQ_W-1:0] seq_q;
  logic send_sq;
  logic send_fn;
  logic [FUNC_W-1:0] send_func;
  logic send_fire;
  logic [FUNC_W-1:0] done_func;
  logic done_any;

  // Pick a scope to send, the SQ scope first
  always_comb begin
    send_fn   = 1'b0;
    send_func = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (fn_state_q[f] == SCOPE_SEND) begin
        send_fn   = 1'b1;
        send_func = FUNC_W'(f);
      end
    end
    send_sq = (sq_state_q == SCOPE_SEND);
  end

  assign abort_msg_valid = send_sq || send_fn;
  assign send_fire = abort_msg_valid && abort_msg_ready;

  always_comb begin
    abort_msg = '0;
    abort_msg.kind = BE_ABORT;
    abort_msg.seq = seq_q;
    if (send_sq) begin
      abort_msg.func = sq_func_q;
      abort_msg.abort_sq = 1'b1;
      abort_msg.sqid = sq_host_q;
    end else begin
      abort_msg.func = send_func;
      abort_msg.abort_sq = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (send_fire) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // Function scopes
  always_comb begin
    fn_state_d = fn_state_q;
    fn_clean_d = fn_clean_q;
    fn_done_pend_d = fn_done_pend_q;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (abort_fn_unclean_valid && (abort_fn_unclean_func == FUNC_W'(f))) begin
        fn_clean_d[f] = 1'b0;
      end
      if (send_fire && !send_sq && (send_func == FUNC_W'(f))) begin
        fn_state_d[f] = SCOPE_WAIT;
      end
      if (abort_ack_valid && (fn_state_q[f] == SCOPE_WAIT) && (fn_seq_q[f] == abort_ack_seq)) begin
        fn_state_d[f] = SCOPE_ACKED;
      end
      if (abort_lap_end) begin
        if (fn_state_q[f] == SCOPE_ACKED) begin
          fn_state_d[f] = SCOPE_LAP;
          fn_clean_d[f] = 1'b1;
        end else if (fn_state_q[f] == SCOPE_LAP) begin
          if (fn_clean_d[f]) begin
            fn_state_d[f] = SCOPE_IDLE;
            fn_done_pend_d[f] = 1'b1;
          end else begin
            fn_clean_d[f] = 1'b1;
          end
        end
      end
      if (done_any && (done_func == FUNC_W'(f))) begin
        fn_done_pend_d[f] = 1'b0;
      end
      if (life_track_abort_valid && (life_track_abort_func == FUNC_W'(f))) begin
        fn_state_d[f] = SCOPE_SEND;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_state_q <= {NUM_FUNC{SCOPE_IDLE}};
      fn_clean_q <= '0;
      fn_seq_q <= '0;
      fn_done_pend_q <= '0;
    end else begin
      fn_state_q <= fn_state_d;
      fn_clean_q <= fn_clean_d;
      fn_done_pend_q <= fn_done_pend_d;
      if (send_fire && !send_sq) begin
        fn_seq_q[send_func] <= seq_q;
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      abort_fn_active[f] = (fn_state_q[f] != SCOPE_IDLE);
      abort_fn_acked[f]  = (fn_state_q[f] == SCOPE_ACKED) || (fn_state_q[f] == SCOPE_LAP);
    end
  end

  // One done pulse per cycle
  always_comb begin
    done_any  = 1'b0;
    done_func = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (fn_done_pend_q[f]) begin
        done_any  = 1'b1;
        done_func = FUNC_W'(f);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_life_abort_done_valid <= 1'b0;
      track_life_abort_done_func  <= '0;
    end else begin
      track_life_abort_done_valid <= done_any;
      if (done_any) begin
        track_life_abort_done_func <= done_func;
      end
    end
  end

  // The owning function of a pool SQ comes from the pool ranges
  assign sq_pool_index = sq_sqid_q - QID_W'(NUM_FUNC);

  always_comb begin
    sq_match_func = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (sq_match_q[f]) begin
        sq_match_func = FUNC_W'(f);
      end
    end
  end

  // SQ scope, one deletion at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_state_q <= SCOPE_IDLE;
      sq_clean_q <= 1'b0;
      sq_sqid_q <= '0;
      sq_func_q <= '0;
      sq_host_q <= '0;
      sq_seq_q <= '0;
      sq_match_q <= '0;
      sq_settled_q <= 1'b0;
      abort_sq_mark_arm <= 1'b0;
      track_qctx_sqabort_done_valid <= 1'b0;
    end else begin
      track_qctx_sqabort_done_valid <= 1'b0;
      abort_sq_mark_arm <= 1'b0;
      sq_settled_q <= (sq_state_q == SCOPE_DECODE);
      for (int f = 0; f < NUM_FUNC; f++) begin
        sq_match_q[f] <= (sq_pool_index >= QID_W'(fw_fn_cfg[f].pool_base)) &&
            (sq_pool_index < (QID_W'(fw_fn_cfg[f].pool_base) + QID_W'(fw_fn_cfg[f].pool_count)));
      end
      unique case (sq_state_q)
        SCOPE_IDLE: begin
          if (qctx_track_sqabort_valid) begin
            sq_state_q <= SCOPE_DECODE;
            sq_sqid_q  <= qctx_track_sqabort_sqid;
          end
        end
        SCOPE_DECODE: begin
          // The range match settles one cycle after the SQ number is taken
          if (sq_settled_q) begin
            sq_state_q <= SCOPE_SEND;
            sq_func_q <= sq_match_func;
            sq_host_q <= HQID_W'(sq_pool_index - QID_W'(fw_fn_cfg[sq_match_func].pool_base)) + 1'b1;
          end
        end
        SCOPE_SEND: begin
          if (send_fire) begin
            sq_state_q <= SCOPE_WAIT;
            sq_seq_q   <= seq_q;
          end
        end
        SCOPE_WAIT: begin
          if (abort_ack_valid && (abort_ack_seq == sq_seq_q)) begin
            sq_state_q <= SCOPE_ACKED;
            sq_clean_q <= 1'b1;
            abort_sq_mark_arm <= 1'b1;
          end
        end
        SCOPE_ACKED: begin
          // The mark returns after one full lap that started once the ACK was seen
          if (abort_sq_unclean) begin
            sq_clean_q <= 1'b0;
          end
          if (abort_sq_mark) begin
            if (sq_clean_q && !abort_sq_unclean) begin
              sq_state_q <= SCOPE_IDLE;
              track_qctx_sqabort_done_valid <= 1'b1;
            end else begin
              sq_clean_q <= 1'b1;
              abort_sq_mark_arm <= 1'b1;
            end
          end
        end
        default: sq_state_q <= SCOPE_IDLE;
      endcase
    end
  end

  assign abort_sq_active = (sq_state_q != SCOPE_IDLE);
  assign abort_sq_acked  = (sq_state_q == SCOPE_ACKED);
  assign abort_sq_sqid   = sq_sqid_q;

endmodule
