// CQ tail, phase and full rule of the completion engine, by induction, where a CQE's slot is fixed
module fv_cpl_slot
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic track_cpl_cqe_valid,
    input cqe_req_t track_cpl_cqe,
    input logic qctx_init_valid,
    input q_init_t qctx_init,
    input logic [QPTR_W-1:0] fetch_cpl_sqhd,
    input logic cpl_atc_req_ready,
    input logic atc_cpl_rsp_valid,
    input atc_rsp_t atc_cpl_rsp,
    input logic cpl_tx_ready,
    input logic regs_cpl_msix_valid,
    input mmio_req_t regs_cpl_msix,
    input logic life_cpl_clear_valid,
    input logic life_cpl_clear_msix,
    input logic [GEN_W-1:0] life_fn_gen,
    input fn_state_e life_fn_state,
    input logic fn_bme,
    input logic fn_ats_en,
    input logic fn_msix_en,
    input logic fn_msix_mask,
    input fn_cfg_t fw_fn_cfg,
    input logic [1:0] host_pop
);

  localparam int unsigned NUM_FUNC = 1;
  localparam int unsigned NUM_POOL = 1;
  localparam int unsigned NUM_TAG = 4;
  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
`ifdef FV_CQ_SIZE
  localparam logic [QPTR_W-1:0] SIZE = QPTR_W'(`FV_CQ_SIZE);
`else
  localparam logic [QPTR_W-1:0] SIZE = QPTR_W'(1);
`endif

  logic track_cpl_cqe_ready;

  bnv_cpl #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL),
      .NUM_TAG (NUM_TAG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .track_cpl_cqe_valid(track_cpl_cqe_valid),
      .track_cpl_cqe_ready(track_cpl_cqe_ready),
      .track_cpl_cqe(track_cpl_cqe),
      .cpl_track_free_valid(),
      .cpl_track_free_tag(),
      .cpl_track_room(),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .cpl_qctx_init_done(),
      .cpl_fetch_sqhd_valid(),
      .cpl_fetch_sqhd_qid(),
      .fetch_cpl_sqhd(fetch_cpl_sqhd),
      .cpl_atc_req_valid(),
      .cpl_atc_req_ready(cpl_atc_req_ready),
      .cpl_atc_req(),
      .atc_cpl_rsp_valid(atc_cpl_rsp_valid),
      .atc_cpl_rsp(atc_cpl_rsp),
      .cpl_atc_rel_valid(),
      .cpl_atc_rel(),
      .cpl_tx_valid(),
      .cpl_tx_ready(cpl_tx_ready),
      .cpl_tx_hdr(),
      .cpl_tx_data(),
      .cpl_tx_last(),
      .cpl_tx_null(),
      .regs_cpl_msix_valid(regs_cpl_msix_valid),
      .regs_cpl_msix(regs_cpl_msix),
      .cpl_regs_msix_rdata_valid(),
      .cpl_regs_msix_rdata(),
      .life_cpl_clear_valid(life_cpl_clear_valid),
      .life_cpl_clear_func('0),
      .life_cpl_clear_msix(life_cpl_clear_msix),
      .cpl_life_fatal_valid(),
      .cpl_life_fatal_func(),
      .cpl_fn_busy(),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fn_bme(fn_bme),
      .fn_ats_en(fn_ats_en),
      .fn_msix_en(fn_msix_en),
      .fn_msix_mask(fn_msix_mask),
      .fw_fn_cfg(fw_fn_cfg)
  );

  // Reset in the first cycle only. Completions and init events name a CQ and a function that
  // exist, and a completion found live has a free slot in its CQ (both checked at the top level
  // by bnv_cpl_fv_sva and bnv_top_ring_fv_sva). Every CQ has this task's size.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
    if (track_cpl_cqe_valid) begin
      assume ((32'(track_cpl_cqe.cqid) < NUM_QUEUE) && (32'(track_cpl_cqe.func) < NUM_FUNC));
    end
    if (qctx_init_valid && qctx_init.is_cq) begin
      assume ((32'(qctx_init.qid) < NUM_QUEUE) && (qctx_init.size == SIZE));
    end
  end

  // Completions taken, and init events two cycles after they arrive, as the unit sees them
  logic take;
  logic t1_valid_q;
  cqe_req_t t1_req_q;
  logic t1_live;
  logic i0_valid_q;
  q_init_t i0_q;
  logic i1_valid_q;
  q_init_t i1_q;

  assign take = track_cpl_cqe_valid && track_cpl_cqe_ready;
  assign t1_live = (t1_req_q.gen == life_fn_gen);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      i0_valid_q <= 1'b0;
      i1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= take;
      i0_valid_q <= qctx_init_valid;
      i1_valid_q <= i0_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take) t1_req_q <= track_cpl_cqe;
    if (qctx_init_valid) i0_q <= qctx_init;
    if (i0_valid_q) i1_q <= i0_q;
  end

  // Reference tail and phase per CQ, known once an init event has set them
  logic [NUM_QUEUE-1:0] ref_known_q;
  logic [NUM_QUEUE-1:0][QPTR_W-1:0] ref_tail_q;
  logic [NUM_QUEUE-1:0] ref_phase_q;
  logic t1_q;
  logic i1_cq;

  assign t1_q  = t1_req_q.cqid[0];
  assign i1_cq = i1_q.qid[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_known_q <= '0;
      ref_tail_q  <= '0;
      ref_phase_q <= '0;
    end else if (i1_valid_q && i1_q.is_cq) begin
      ref_known_q[i1_cq] <= 1'b1;
      ref_tail_q[i1_cq]  <= '0;
      ref_phase_q[i1_cq] <= 1'b1;
    end else if (t1_valid_q && t1_live) begin
      if (ref_tail_q[t1_q] == SIZE) begin
        ref_tail_q[t1_q]  <= '0;
        ref_phase_q[t1_q] <= !ref_phase_q[t1_q];
      end else begin
        ref_tail_q[t1_q] <= ref_tail_q[t1_q] + 1'b1;
      end
    end
  end

  // Host ring per CQ: slots written and not yet taken, filled from the reference tail and popped
  // one at a time at the host head, which wraps with a phase of its own
  localparam int unsigned SLOTS = 4;
  logic [NUM_QUEUE-1:0][2:0] fill_q;
  logic [NUM_QUEUE-1:0][1:0] host_head_q;
  logic [NUM_QUEUE-1:0] host_phase_q;
  logic [NUM_QUEUE-1:0][SLOTS-1:0] host_full_q;
  logic [NUM_QUEUE-1:0][SLOTS-1:0] host_pbit_q;
  logic [NUM_QUEUE-1:0] pop;
  logic t1_count;

  assign t1_count = t1_valid_q && t1_live && ref_known_q[t1_q];

  always_comb begin
    for (int q = 0; q < NUM_QUEUE; q++) begin
      pop[q] = host_pop[q] && ref_known_q[q] && host_full_q[q][host_head_q[q]];
    end
  end

  always_comb begin
    if (t1_valid_q && t1_live) assume (fill_q[t1_q] < 3'(SIZE));
  end

  // What the completion one stage on must carry
  logic t2_valid_q;
  logic t2_check_q;
  logic t2_q;
  logic [QPTR_W-1:0] t2_tail_q;
  logic t2_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid_q <= 1'b0;
      t2_check_q <= 1'b0;
      t2_q <= 1'b0;
      t2_tail_q  <= '0;
      t2_phase_q <= 1'b0;
    end else begin
      t2_valid_q <= t1_valid_q;
      t2_check_q <= t1_valid_q && t1_live && ref_known_q[t1_q];
      t2_q <= t1_q;
      t2_tail_q  <= ref_tail_q[t1_q];
      t2_phase_q <= ref_phase_q[t1_q];
    end
  end

  logic write_slot;
  logic [1:0] write_row;
  logic write_q;

  assign write_slot = t2_check_q;
  assign write_row = dut.s2_ptr_q.tail[1:0];
  assign write_q = dut.s2_cqe_q.cqid[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      host_head_q <= '0;
      host_phase_q <= '1;
      host_full_q <= '0;
      host_pbit_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUE; q++) begin
        fill_q[q] <= fill_q[q] + 3'(t1_count && (t1_q == 1'(q))) - 3'(pop[q]);
        if (pop[q]) begin
          host_full_q[q][host_head_q[q]] <= 1'b0;
          host_head_q[q] <= (host_head_q[q] == 2'(SIZE)) ? '0 : host_head_q[q] + 1'b1;
          if (host_head_q[q] == 2'(SIZE)) host_phase_q[q] <= !host_phase_q[q];
        end
        if (write_slot && (write_q == 1'(q))) begin
          host_full_q[q][write_row] <= 1'b1;
          host_pbit_q[q][write_row] <= dut.push_entry.cqe[112];
        end
        // A new CQ starts empty, and a CQE of the old one still in flight is dropped
        if (i1_valid_q && i1_q.is_cq && (i1_cq == 1'(q))) begin
          fill_q[q] <= '0;
          host_head_q[q] <= '0;
          host_phase_q[q] <= 1'b1;
          host_full_q[q] <= '0;
        end
      end
    end
  end

  // No CQE lands in a full CQ, each lands in the next slot past the last one, and the host
  // finds the phase it expects at every slot it takes
  always_comb begin
    if (rst_n && write_slot) begin
      assert (!host_full_q[write_q][write_row]);
      assert (32'(fill_q[write_q]) <= 32'(SIZE));
    end
    if (rst_n) begin
      for (int q = 0; q < NUM_QUEUE; q++) begin
        assert (fill_q[q] <= 3'(SIZE));
        if (pop[q]) assert (host_pbit_q[q][host_head_q[q]] == host_phase_q[q]);
      end
    end
  end

  // A live CQE takes the slot at the tail with the lap's phase. The tail steps by one per live
  // CQE and wraps to 0 after slot SIZE, where the phase flips, and a stale CQE moves nothing.
  always_comb begin
    if (rst_n) begin
      assert (dut.s2_valid_q == t2_valid_q);
      if (t2_check_q) begin
        assert (dut.s2_ptr_q.tail == t2_tail_q);
        assert (dut.s2_ptr_q.phase == t2_phase_q);
        assert (dut.push_entry.row == t2_tail_q[7:0]);
        assert (dut.push_entry.cqe[112] == t2_phase_q);
      end
      for (int q = 0; q < NUM_QUEUE; q++) begin
        assert (ref_tail_q[q] <= SIZE);
        if (ref_known_q[q]) begin
          assert (dut.u_ptr_ram.g_flops.mem_array[q] == {ref_tail_q[q], ref_phase_q[q]});
        end
      end
    end
  end

`ifdef FV_LEMMAS
  // Pipeline lemmas: the unit's stages hold what the reference saw, and what stage 1 read or
  // forwards is the array word
  logic [QPTR_W-1:0] ctx_size_word [NUM_QUEUE];
  always_comb begin
    for (int q = 0; q < NUM_QUEUE; q++) begin
      ctx_size_word[q] = dut.u_ctx_ram.g_flops.mem_array[q][QPTR_W+VEC_W+1+FUNC_W-1-:QPTR_W];
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (dut.s1_cqe_valid_q == t1_valid_q);
      if (t1_valid_q) assert (dut.s1_cqe_q == t1_req_q);
      assert (dut.init_pend_q == i0_valid_q);
      if (i0_valid_q) assert (dut.init_q == i0_q);
      assert (dut.s1_init_valid_q == i1_valid_q);
      if (i1_valid_q) assert (dut.s1_init_q == i1_q);
      if (i0_valid_q && i0_q.is_cq) assert ((32'(i0_q.qid) < NUM_QUEUE) && (i0_q.size == SIZE));
      if (i1_valid_q && i1_q.is_cq) assert ((32'(i1_q.qid) < NUM_QUEUE) && (i1_q.size == SIZE));
      if (t1_valid_q) begin
        assert ((32'(t1_req_q.cqid) < NUM_QUEUE) && (32'(t1_req_q.func) < NUM_FUNC));
      end
      assert (!(t1_valid_q && i1_valid_q));
      if (dut.fwd_ptr_valid_q) begin
        assert (dut.u_ptr_ram.g_flops.mem_array[dut.fwd_ptr_qid_q] == dut.fwd_ptr_q);
      end
      if (dut.fwd_ctx_valid_q) begin
        assert (dut.u_ctx_ram.g_flops.mem_array[dut.fwd_ctx_qid_q] == dut.fwd_ctx_q);
        assert (dut.fwd_ctx_q.size == SIZE);
      end
      if (t1_valid_q && !(dut.fwd_ptr_valid_q && (dut.fwd_ptr_qid_q == t1_q))) begin
        assert (dut.ptr_rd_data == dut.u_ptr_ram.g_flops.mem_array[t1_q]);
      end
      if (t1_valid_q && !(dut.fwd_ctx_valid_q && (dut.fwd_ctx_qid_q == t1_q))) begin
        assert (dut.ctx_rd_data == dut.u_ctx_ram.g_flops.mem_array[t1_q]);
      end
      for (int q = 0; q < NUM_QUEUE; q++) begin
        if (ref_known_q[q]) assert (ctx_size_word[q] == SIZE);
      end
      // Host ring: the reference tail is fill slots past the host head, every slot in between
      // is written except the one still in stage 2, and each carries its lap's phase
      if (t2_check_q) assert (t2_tail_q == dut.s2_ptr_q.tail);
      for (int q = 0; q < NUM_QUEUE; q++) begin
        if (!ref_known_q[q]) assert ((fill_q[q] == '0) && (host_full_q[q] == '0));
        assert (host_head_q[q] <= 2'(SIZE));
        if (ref_known_q[q]) begin
        assert (3'(ref_tail_q[q] + 16'(SIZE) + 16'd1 - 16'(host_head_q[q])) % (3'(SIZE) + 3'd1) ==
                fill_q[q] % (3'(SIZE) + 3'd1));
        assert (ref_phase_q[q] == ((ref_tail_q[q] >= 16'(host_head_q[q])) ? host_phase_q[q] :
                                   !host_phase_q[q]));
        for (int s = 0; s < SLOTS; s++) begin
          logic [2:0] gap;
          logic in_flight;
          if (s > int'(SIZE)) begin
            assert (!host_full_q[q][s]);
          end else begin
            gap = (s >= int'(host_head_q[q])) ? 3'(s - int'(host_head_q[q])) :
                3'(s + int'(SIZE) + 1 - int'(host_head_q[q]));
            in_flight = t2_check_q && (t2_q == 1'(q)) && (t2_tail_q == 16'(s));
            assert (host_full_q[q][s] == ((gap < fill_q[q]) && !in_flight));
            if (host_full_q[q][s]) begin
              assert (host_pbit_q[q][s] == ((s >= int'(host_head_q[q])) ? host_phase_q[q] :
                                            !host_phase_q[q]));
            end
          end
        end
        end
      end
    end
  end
`endif

  // Reachability: the wrap on both sizes, with the phase flipped on the second lap
  always_comb begin
    if (rst_n) begin
      cover (t2_check_q && (t2_tail_q == SIZE) && t2_phase_q);
      cover (t2_check_q && (t2_tail_q == '0) && !t2_phase_q);
      cover (t2_valid_q && !t2_check_q && dut.s2_valid_q);
      cover (write_slot && (fill_q[write_q] == 3'(SIZE)) && (host_head_q[write_q] != '0));
      cover (pop[1] && (host_head_q[1] == '0) && !host_phase_q[1]);
    end
  end

endmodule
