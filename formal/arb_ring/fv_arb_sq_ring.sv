// SQ ring rules of the arbiter's read-modify-write pipeline, by induction
module fv_arb_sq_ring
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic op_valid,
    input arb_op_t op,
    input logic done_valid,
    input logic [QID_W-1:0] done_sqid,
    input logic [GRANT_W-1:0] done_count,
    input logic [1:0] fn_gone,
    input logic [1:0] fn_reset,
    input logic [GEN_W-1:0] life_fn_gen,
    input logic [31:0] regs_fn_cc
);

  localparam int unsigned NUM_FUNC = 1;
  localparam int unsigned NUM_POOL = 1;
  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
`ifdef FV_SQ_SIZE
  localparam logic [QPTR_W-1:0] SIZE = QPTR_W'(`FV_SQ_SIZE);
`else
  localparam logic [QPTR_W-1:0] SIZE = QPTR_W'(1);
`endif

  logic c_valid;
  arb_op_t c_op;
  logic grant_valid;
  grant_t grant;
  logic baddb_valid;
  baddb_t baddb;

  bnv_arb_sq #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid(op_valid),
      .op(op),
      .b_valid(),
      .b_op(),
      .c_valid(c_valid),
      .c_op(c_op),
      .grant_valid(grant_valid),
      .grant(grant),
      .res_valid(),
      .res_func(),
      .res_refund(),
      .app_valid(),
      .app_list(),
      .app_first(),
      .app_last(),
      .flush_valid(),
      .flush_list(),
      .link_wr_valid(),
      .link_wr_addr(),
      .link_wr_data(),
      .flush_req_valid(),
      .flush_req_list(),
      .splice_req_valid(),
      .splice_req_cqid(),
      .baddb_valid(baddb_valid),
      .baddb(baddb),
      .init_done(),
      .slot_grant_valid(),
      .slot_grant_tag(),
      .aer_retry(),
      .done_valid(done_valid),
      .done_sqid(done_sqid),
      .done_count(done_count),
      .relist_valid(),
      .relist_sqid(),
      .fn_gone(fn_gone[NUM_FUNC-1:0]),
      .fn_reset(fn_reset[NUM_FUNC-1:0]),
      .life_fn_gen(life_fn_gen),
      .regs_fn_cc(regs_fn_cc)
  );

  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Operations on an SQ name one that exists, and a grant carries a budget of one to eight. Both
  // are checked at the top level by bnv_arb_sq_fv_sva. Every SQ is created with this task's size.
  logic sq_kind;
  assign sq_kind = (op.kind == OP_GRANT) || (op.kind == OP_RELIST) || (op.kind == OP_DONE) ||
      (op.kind == OP_DB_SQ) || (op.kind == OP_SQ_CREATE) || (op.kind == OP_SQ_DELETE);

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
    if (op_valid && sq_kind) assume (32'(op.sqid) < NUM_QUEUE);
    if (op_valid && (op.kind == OP_GRANT)) begin
      assume ((op.budget != '0) && (op.budget <= BUDGET_W'(MAX_GRANT)));
    end
    if (op_valid && (op.kind == OP_SQ_CREATE)) assume (op.value == SIZE);
  end

  // Reference ring per SQ, advanced by each operation as it leaves stage C. The entry count is
  // kept apart from the pointers, so a full ring and an empty one are different states here.
  logic [NUM_QUEUE-1:0] ref_valid_q;
  logic [NUM_QUEUE-1:0][QPTR_W-1:0] ref_tail_q;
  logic [NUM_QUEUE-1:0][QPTR_W-1:0] ref_head_q;
  logic [NUM_QUEUE-1:0][QPTR_W:0] ref_count_q;

  function automatic logic [QPTR_W:0] ahead(input logic [QPTR_W-1:0] to_ptr,
                                            input logic [QPTR_W-1:0] from_ptr);
    if (to_ptr >= from_ptr) return {1'b0, to_ptr} - {1'b0, from_ptr};
    else return {1'b0, to_ptr} + {1'b0, SIZE} + 1'b1 - {1'b0, from_ptr};
  endfunction

  logic c_sq;
  logic [QID_W-1:0] c_q;
  logic c_live;
  logic [QPTR_W:0] db_count;
  logic db_range;
  logic db_passes;
  logic [QPTR_W:0] head_sum;

  assign c_sq = c_valid && (32'(c_op.sqid) < NUM_QUEUE);
  assign c_q = c_op.sqid;
  assign c_live = c_sq && ref_valid_q[c_q[0]];
  assign db_count = ahead(c_op.value, ref_head_q[c_q[0]]);
  assign db_range = (c_op.value > SIZE);
  assign db_passes = !db_range && (db_count < ref_count_q[c_q[0]]);
  assign head_sum = {1'b0, ref_head_q[c_q[0]]} + (QPTR_W + 1)'(grant.count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
      ref_tail_q  <= '0;
      ref_head_q  <= '0;
      ref_count_q <= '0;
    end else if (c_sq) begin
      case (c_op.kind)
        OP_SQ_CREATE: begin
          ref_valid_q[c_q[0]] <= 1'b1;
          ref_tail_q[c_q[0]]  <= '0;
          ref_head_q[c_q[0]]  <= '0;
          ref_count_q[c_q[0]] <= '0;
        end
        OP_SQ_DELETE: ref_valid_q[c_q[0]] <= 1'b0;
        OP_DB_SQ: begin
          if (c_live && !db_range && !db_passes) begin
            ref_tail_q[c_q[0]]  <= c_op.value;
            ref_count_q[c_q[0]] <= db_count;
          end
        end
        OP_GRANT: begin
          if (grant_valid) begin
            ref_head_q[c_q[0]] <= (head_sum == {1'b0, SIZE} + 1'b1) ? '0 : head_sum[QPTR_W-1:0];
            ref_count_q[c_q[0]] <= ref_count_q[c_q[0]] - (QPTR_W + 1)'(grant.count);
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Ring rules at stage C
  always_comb begin
    if (rst_n && c_valid && (c_op.kind == OP_DB_SQ)) begin
      // A tail beyond the ring or one that would pass the fetch head is rejected, any other is
      // taken, and a doorbell to a deleted SQ is dropped
      assert (baddb_valid == (c_live && (db_range || db_passes)));
      if (baddb_valid) begin
        assert (!baddb.is_cq && (baddb.value == c_op.value));
        assert (baddb.reason == (db_range ? BADDB_RANGE : BADDB_PASSES_HEAD));
      end
    end
    if (rst_n && c_valid && (c_op.kind == OP_SQ_CREATE)) assert (!baddb_valid);
    if (rst_n && grant_valid) begin
      // The fetch head never passes the tail, a grant never runs over the wrap, and an empty
      // ring gives nothing
      assert (c_valid && (c_op.kind == OP_GRANT) && c_live);
      assert (grant.sqid == c_op.sqid);
      assert (grant.head == ref_head_q[c_q[0]]);
      assert (grant.size == SIZE);
      assert ((grant.count != '0) && (grant.count <= c_op.budget));
      assert ((QPTR_W + 1)'(grant.count) <= ref_count_q[c_q[0]]);
      assert (head_sum <= {1'b0, SIZE} + 1'b1);
    end
  end

  // The arbiter's pointers match the reference, so its entry count is the true count, from 0
  // when empty to SIZE when full
  for (genvar q = 0; q < NUM_QUEUE; q++) begin : g_q
    always_comb begin
      if (rst_n) begin
        assert (ref_count_q[q] <= {1'b0, SIZE});
        assert ((ref_tail_q[q] <= SIZE) && (ref_head_q[q] <= SIZE));
        assert (ahead(ref_tail_q[q], ref_head_q[q]) == ref_count_q[q]);
        assert (dut.sq_valid_q[q] == ref_valid_q[q]);
        if (ref_valid_q[q]) begin
          assert (sq_ptr_t'(dut.u_ptr_ram.g_flops.mem_array[q]).tail == ref_tail_q[q]);
          assert (sq_ptr_t'(dut.u_ptr_ram.g_flops.mem_array[q]).head == ref_head_q[q]);
          assert (sq_cfg_t'(dut.u_cfg_ram.g_flops.mem_array[q]).size == SIZE);
        end
      end
    end
  end

`ifdef FV_LEMMAS
  // Pipeline lemmas: what stage B read, the write-back copies and stage C's writes agree with the
  // arrays and with the reference
  logic sq_kind_b;
  assign sq_kind_b = (dut.b_op_q.kind == OP_GRANT) || (dut.b_op_q.kind == OP_RELIST) ||
      (dut.b_op_q.kind == OP_DONE) || (dut.b_op_q.kind == OP_DB_SQ) ||
      (dut.b_op_q.kind == OP_SQ_CREATE) || (dut.b_op_q.kind == OP_SQ_DELETE);

  always_comb begin
    if (rst_n) begin
      if (dut.b_valid_q && sq_kind_b) assert (32'(dut.b_op_q.sqid) < NUM_QUEUE);
      if (dut.c_ptr_we_q || dut.c_cfg_we_q || dut.c_valid_we_q) begin
        assert (dut.c_valid_q && (32'(dut.c_op_q.sqid) < NUM_QUEUE));
      end
      if (dut.wb_ptr_we_q) begin
        assert (32'(dut.wb_ptr_addr_q) < NUM_QUEUE);
        assert (dut.u_ptr_ram.g_flops.mem_array[dut.wb_ptr_addr_q[0]] == dut.wb_ptr_q);
      end
      if (dut.wb_cfg_we_q) begin
        assert (32'(dut.wb_cfg_addr_q) < NUM_QUEUE);
        assert (dut.u_cfg_ram.g_flops.mem_array[dut.wb_cfg_addr_q[0]] == dut.wb_cfg_q);
      end
      if (dut.b_valid_q && sq_kind_b && !(dut.wb_ptr_we_q && (dut.wb_ptr_addr_q == dut.b_op_q.sqid))) begin
        assert (dut.ptr_rd == dut.u_ptr_ram.g_flops.mem_array[dut.b_op_q.sqid[0]]);
      end
      if (dut.b_valid_q && sq_kind_b && !(dut.wb_cfg_we_q && (dut.wb_cfg_addr_q == dut.b_op_q.sqid))) begin
        assert (dut.cfg_rd == dut.u_cfg_ram.g_flops.mem_array[dut.b_op_q.sqid[0]]);
      end
      if (dut.c_cfg_we_q) assert (dut.c_cfg_q.size == SIZE);
      if (dut.c_ptr_we_q) begin
        if (c_op.kind == OP_SQ_CREATE) assert (dut.c_ptr_q == '0);
        else if (c_op.kind == OP_DB_SQ) begin
          assert (c_live && !db_range && !db_passes);
          assert (dut.c_ptr_q.tail == c_op.value);
          assert (dut.c_ptr_q.head == ref_head_q[c_q[0]]);
        end else if (grant_valid) begin
          assert (c_op.kind == OP_GRANT);
          assert (dut.c_ptr_q.tail == ref_tail_q[c_q[0]]);
          assert (dut.c_ptr_q.head ==
                  ((head_sum == {1'b0, SIZE} + 1'b1) ? '0 : head_sum[QPTR_W-1:0]));
        end else begin
          // A pop or a relist check writes back only its list flag
          assert ((c_op.kind == OP_GRANT) || (c_op.kind == OP_RELIST) || (c_op.kind == OP_DONE));
          if (c_live) begin
            assert (dut.c_ptr_q.tail == ref_tail_q[c_q[0]]);
            assert (dut.c_ptr_q.head == ref_head_q[c_q[0]]);
          end
        end
      end
      if (dut.c_valid_we_q) begin
        assert ((dut.c_op_q.kind == OP_SQ_CREATE) || (dut.c_op_q.kind == OP_SQ_DELETE));
        assert (dut.c_valid_bit_q == (dut.c_op_q.kind == OP_SQ_CREATE));
      end
    end
  end
`endif

  // Reachability: a full ring granted, a full ring rung with its own tail, both rejections
  always_comb begin
    if (rst_n) begin
      cover (grant_valid && (ref_count_q[c_q[0]] == {1'b0, SIZE}));
      cover (grant_valid && (head_sum == {1'b0, SIZE} + 1'b1) && (ref_head_q[c_q[0]] != '0));
      cover (c_live && (c_op.kind == OP_DB_SQ) && !baddb_valid &&
             (ref_count_q[c_q[0]] == {1'b0, SIZE}) && (c_op.value == ref_tail_q[c_q[0]]));
      cover (baddb_valid && (baddb.reason == BADDB_PASSES_HEAD));
      cover (baddb_valid && (baddb.reason == BADDB_RANGE));
    end
  end

endmodule
