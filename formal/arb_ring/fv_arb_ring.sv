// Ring and CQ slot rules of the arbiter for one SQ on one CQ
module fv_arb_ring
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QPTR_W-1:0] sq_size_in,
    input logic [QPTR_W-1:0] cq_size_in,
    input logic db_valid_in,
    input logic db_is_cq_in,
    input logic [QPTR_W-1:0] db_value_in,
    input logic grant_ready_in,
    input logic done_valid_in
);

  localparam int unsigned NUM_FUNC = 1;
  localparam int unsigned NUM_POOL = 1;
  localparam int unsigned NUM_TAG = 64;
  localparam logic [QID_W-1:0] SQ = QID_W'(1);
  localparam logic [QID_W-1:0] CQ = QID_W'(1);

  logic regs_arb_db_valid;
  logic regs_arb_db_ready;
  db_event_t regs_arb_db;
  logic arb_fw_baddb_valid;
  baddb_t arb_fw_baddb;
  logic qctx_init_valid;
  q_init_t qctx_init;
  logic arb_qctx_init_done;
  logic arb_fetch_grant_valid;
  grant_t arb_fetch_grant;
  logic fetch_arb_done_valid;
  logic fetch_arb_done_ready;
  fetch_done_t fetch_arb_done;
  credit_rel_t credit;
  logic track_arb_slot_ready;
  logic arb_track_slot_grant_valid;
  logic [TAG_W-1:0] arb_track_slot_grant_tag;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;
  glb_cfg_t fw_glb_cfg;

  // Sizes are free but fixed
  logic [QPTR_W-1:0] sq_size_q;
  logic [QPTR_W-1:0] cq_size_q;

  // Sizes are taken during reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sq_size_q <= sq_size_in;
      cq_size_q <= cq_size_in;
    end
  end

  // Setup: CQ create, then SQ create
  logic [1:0] setup_q;
  logic setup_wait_q;

  // Host and fetch models
  logic [QPTR_W-1:0] tail_q;
  logic [QPTR_W-1:0] head_q;
  logic [QPTR_W-1:0] cq_head_q;
  logic [QPTR_W:0] used_q;
  logic [2:0] fetching_q;
  logic [3:0][GRANT_W-1:0] done_fifo_q;
  logic grant_fire;
  logic done_fire;
  logic db_fire;
  logic [QPTR_W:0] entries;

  always_comb begin
    life_fn_state[0] = FN_RUN;
    fw_fn_cfg[0] = '0;
    fw_fn_cfg[0].weight = 4'd1;
    fw_fn_cfg[0].arb_burst = 3'd7;
    fw_fn_cfg[0].shared_cap = 12'd32;
    fw_glb_cfg = '0;
    fw_glb_cfg.quantum_scale = 8'd2;
  end

  bnv_arb #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL),
      .NUM_TAG (NUM_TAG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_arb_db_valid(regs_arb_db_valid),
      .regs_arb_db_ready(regs_arb_db_ready),
      .regs_arb_db(regs_arb_db),
      .arb_fw_baddb_valid(arb_fw_baddb_valid),
      .arb_fw_baddb(arb_fw_baddb),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .arb_qctx_init_done(arb_qctx_init_done),
      .arb_fetch_grant_valid(arb_fetch_grant_valid),
      .arb_fetch_grant_ready(grant_ready_in),
      .arb_fetch_grant(arb_fetch_grant),
      .fetch_arb_done_valid(fetch_arb_done_valid),
      .fetch_arb_done_ready(fetch_arb_done_ready),
      .fetch_arb_done(fetch_arb_done),
      .fetch_arb_credit_valid(1'b0),
      .fetch_arb_credit('0),
      .track_arb_credit_valid(done_fire),
      .track_arb_credit(credit),
      .track_arb_slot_valid(1'b0),
      .track_arb_slot_ready(track_arb_slot_ready),
      .track_arb_slot('0),
      .arb_track_slot_grant_valid(arb_track_slot_grant_valid),
      .arb_track_slot_grant_tag(arb_track_slot_grant_tag),
      .dma_arb_bytes_valid(1'b0),
      .dma_arb_bytes_func('0),
      .dma_arb_bytes_count('0),
      .life_fn_state(life_fn_state),
      .life_fn_gen('0),
      .regs_fn_cc('0),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg),
      .fn_mrrs('0)
  );

  assign entries = ring_dist(tail_q, head_q, sq_size_q);
  assign grant_fire = arb_fetch_grant_valid && grant_ready_in;
  assign done_fire = fetch_arb_done_valid && fetch_arb_done_ready;
  assign db_fire = regs_arb_db_valid && regs_arb_db_ready;
  assign fetch_arb_done_valid = done_valid_in && (fetching_q != '0);
  assign fetch_arb_done.sqid = SQ;
  assign fetch_arb_done.count = done_fifo_q[0];
  assign credit.func = '0;
  assign credit.admin = 1'b0;
  assign credit.count = done_fifo_q[0];

  // Doorbells only after setup; the host never passes its own head
  assign regs_arb_db_valid = db_valid_in && (setup_q == 2'd2);
  assign regs_arb_db.func = '0;
  assign regs_arb_db.is_cq = db_is_cq_in;
  assign regs_arb_db.qid = db_is_cq_in ? CQ : SQ;
  assign regs_arb_db.value = db_value_in;

  always_comb begin
    qctx_init = '0;
    qctx_init.is_cq = (setup_q == 2'd0);
    qctx_init.qid = (setup_q == 2'd0) ? CQ : SQ;
    qctx_init.size = (setup_q == 2'd0) ? cq_size_q : sq_size_q;
    qctx_init.cqid = CQ;
    qctx_init.prio = PRIO_HIGH;
    qctx_init.host_qid = 16'd1;
    qctx_init_valid = rst_n && !setup_wait_q && (setup_q < 2'd2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= '0;
      setup_wait_q <= 1'b0;
      tail_q <= '0;
      head_q <= '0;
      cq_head_q <= '0;
      used_q <= '0;
      fetching_q <= '0;
      done_fifo_q <= '0;
    end else begin
      if (qctx_init_valid) setup_wait_q <= 1'b1;
      if (arb_qctx_init_done) begin
        setup_wait_q <= 1'b0;
        setup_q <= setup_q + 1'b1;
      end
      if (db_fire && !db_is_cq_in) tail_q <= db_value_in;
      if (db_fire && db_is_cq_in) begin
        cq_head_q <= db_value_in;
        used_q <= used_q - ring_dist(db_value_in, cq_head_q, cq_size_q);
      end
      if (grant_fire) begin
        head_q <= (32'(head_q) + 32'(arb_fetch_grant.count) == 32'(sq_size_q) + 1) ? '0 :
            head_q + QPTR_W'(arb_fetch_grant.count);
      end
      if (grant_fire && !(db_fire && db_is_cq_in)) begin
        used_q <= used_q + (QPTR_W + 1)'(arb_fetch_grant.count);
      end else if (grant_fire) begin
        used_q <= used_q + (QPTR_W + 1)'(arb_fetch_grant.count) -
            ring_dist(db_value_in, cq_head_q, cq_size_q);
      end
      if (grant_fire && !done_fire) begin
        done_fifo_q[fetching_q[1:0]] <= arb_fetch_grant.count;
        fetching_q <= fetching_q + 1'b1;
      end else if (done_fire && !grant_fire) begin
        done_fifo_q <= {GRANT_W'(0), done_fifo_q[3:1]};
        fetching_q <= fetching_q - 1'b1;
      end else if (done_fire && grant_fire) begin
        done_fifo_q <= {GRANT_W'(0), done_fifo_q[3:1]};
        done_fifo_q[fetching_q[1:0]-2'd1] <= arb_fetch_grant.count;
      end
    end
  end

  // Reset in the first cycle only, sizes small, host doorbells legal
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
    assume ((sq_size_in >= 16'd1) && (sq_size_in <= 16'd4));
    assume ((cq_size_in >= 16'd1) && (cq_size_in <= 16'd3));
    if (regs_arb_db_valid && !db_is_cq_in) begin
      assume (db_value_in <= sq_size_q);
      assume (ring_dist(db_value_in, head_q, sq_size_q) >= entries);
    end
    if (regs_arb_db_valid && db_is_cq_in) begin
      assume (db_value_in <= cq_size_q);
      assume (ring_dist(db_value_in, cq_head_q, cq_size_q) <= used_q);
    end
  end

  // Ring and slot rules
  always_comb begin
    if (rst_n && arb_fetch_grant_valid) begin
      assert (arb_fetch_grant.head == head_q);
      assert (arb_fetch_grant.count != '0);
      assert ((QPTR_W + 1)'(arb_fetch_grant.count) <= entries);
      assert (32'(arb_fetch_grant.head) + 32'(arb_fetch_grant.count) <= 32'(sq_size_q) + 1);
      assert (used_q + (QPTR_W + 1)'(arb_fetch_grant.count) <= (QPTR_W + 1)'(cq_size_q));
    end
    if (rst_n) begin
      assert (!arb_fw_baddb_valid);
      assert (fetching_q <= 3'd4);
    end
  end

  // Reachability of the interesting cases
  logic was_full_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) was_full_q <= 1'b0;
    else if (used_q == (QPTR_W + 1)'(cq_size_q)) was_full_q <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (arb_qctx_init_done);
      cover (setup_q == 2'd2);
      cover (db_fire);
      cover (arb_fetch_grant_valid);
      cover (grant_fire && (arb_fetch_grant.count >= 4'd2));
      cover (grant_fire && (head_q != '0) &&
             (32'(head_q) + 32'(arb_fetch_grant.count) == 32'(sq_size_q) + 1));
      cover (grant_fire && was_full_q && (cq_size_q == 16'd2));
    end
  end

endmodule
