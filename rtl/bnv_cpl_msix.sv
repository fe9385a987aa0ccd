// MSI-X tables, pending bits, coalescing and message engine of the completion unit.
// Every function has 32 table entries in one 1R1W RAM and its pending bits and mask bits in
// flops. An entry that was never written since reset or a function clear reads as its reset
// value (mask set, address and data zero), tracked by a valid bit, so no sweep is needed.
// Host accesses own the RAM read port, and message reads take the cycles the host leaves free.
// Coalescing counts CQEs per vector in a RAM, eight vectors to a word, and stamps the tick of
// the first one, and a scan that visits one vector per cycle releases vectors whose time has run
// out. Every lookup into the 2,048 per-vector flops is taken from a registered index, and the
// scan reads its settings a cycle ahead, so no flop select feeds another one.
module bnv_cpl_msix
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    localparam int unsigned NUM_ENTRY = NUM_FUNC * NUM_VEC,
    localparam int unsigned ENTRY_W = $clog2(NUM_ENTRY),
    localparam int unsigned REQ_DEPTH = 8,
    localparam int unsigned OUT_DEPTH = 4,
    localparam int unsigned BUSY_W = 5,
    localparam int unsigned COAL_TICK = 400,
    localparam int unsigned TICK_W = $clog2(COAL_TICK),
    localparam int unsigned STAMP_W = 17,
    localparam int unsigned COUNT_LANES = 8,
    localparam int unsigned LANE_W = $clog2(COUNT_LANES),
    localparam int unsigned COUNT_WORDS = NUM_ENTRY / COUNT_LANES,
    localparam int unsigned COUNT_WORD_W = $clog2(COUNT_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Host access
    input logic regs_cpl_msix_valid,
    input mmio_req_t regs_cpl_msix,
    output logic cpl_regs_msix_rdata_valid,
    output logic [63:0] cpl_regs_msix_rdata,

    // Message request after a CQE
    input logic cqe_msix_req_valid,
    output logic cqe_msix_req_room,
    input logic [FUNC_W-1:0] cqe_msix_req_func,
    input logic [GEN_W-1:0] cqe_msix_req_gen,
    input logic [VEC_W-1:0] cqe_msix_req_vector,
    input logic cqe_msix_req_admin,

    // Message to the transmit mux
    output logic msix_tx_valid,
    input logic msix_tx_ready,
    output logic [FUNC_W-1:0] msix_tx_func,
    output logic [ADDR_W-1:0] msix_tx_addr,
    output logic [31:0] msix_tx_data,

    // Function clear
    input logic life_cpl_clear_valid,
    input logic [FUNC_W-1:0] life_cpl_clear_func,
    input logic life_cpl_clear_msix,

    output logic [NUM_FUNC-1:0] msix_fn_busy,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic [NUM_FUNC-1:0] fn_msix_en,
    input logic [NUM_FUNC-1:0] fn_msix_mask,
    input logic [NUM_FUNC-1:0][7:0] coal_count,
    input logic [NUM_FUNC-1:0][15:0] coal_time,
    input logic [NUM_FUNC-1:0][NUM_VEC-1:0] coal_disable
);

  typedef struct packed {
    logic [31:0] control;
    logic [31:0] data;
    logic [31:0] addr_hi;
    logic [31:0] addr_lo;
  } msix_entry_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0]  gen;
    logic [VEC_W-1:0]  vector;
  } msix_req_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [ADDR_W-1:0] addr;
    logic [31:0] data;
  } msix_msg_t;

  localparam msix_entry_t ENTRY_RESET = '{control: 32'h1, default: '0};
  localparam logic [BAR_ADDR_W-1:0] TABLE_END = BAR_MSIX_TABLE + BAR_ADDR_W'(NUM_VEC * 16);

  // Table state
  logic [NUM_ENTRY-1:0] entry_valid_q;
  logic [NUM_FUNC-1:0][NUM_VEC-1:0] vec_mask_q;
  logic [NUM_FUNC-1:0][NUM_VEC-1:0] pba_q;

  // RAM ports
  logic table_rd_en;
  logic [ENTRY_W-1:0] table_rd_addr;
  msix_entry_t table_rd_data;
  logic table_wr_en;
  logic [ENTRY_W-1:0] table_wr_addr;
  msix_entry_t table_wr_data;

  // Read forwarding
  logic [ENTRY_W-1:0] fwd_rd_addr_q;
  logic rd_valid_next;
  logic rd_valid_q;
  logic fwd_wr_valid_q;
  logic [ENTRY_W-1:0] fwd_wr_addr_q;
  msix_entry_t fwd_wr_data_q;
  msix_entry_t rd_entry;

  // Host pipeline
  logic host_is_table;
  logic host_is_pba;
  logic [ENTRY_W-1:0] host_index;
  logic host_valid_m1;
  // Requester ID, tag and attributes belong to the register target's completion
  /* verilator lint_off UNUSEDSIGNAL */
  mmio_req_t host_req_m1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic host_is_table_m1;
  logic host_is_pba_m1;
  logic [ENTRY_W-1:0] host_index_m1;
  msix_entry_t host_old_m1;
  msix_entry_t host_new_m1;
  logic [63:0] host_old_qword_m1;
  logic [63:0] host_new_qword_m1;
  logic host_write_m1;
  logic rdata_valid_q;
  logic [63:0] rdata_q;

  // CQE request, registered
  logic cqe_valid_q;
  logic [FUNC_W-1:0] cqe_func_q;
  logic [GEN_W-1:0] cqe_gen_q;
  logic [VEC_W-1:0] cqe_vector_q;
  logic cqe_admin_q;

  // Message request queue
  logic req_pop_valid;
  logic req_pop_ready;
  // Room is checked before the CQE that pushes is sent
  /* verilator lint_off UNUSEDSIGNAL */
  logic req_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  msix_req_t req_push;
  msix_req_t req_head;
  logic [$clog2(REQ_DEPTH+1)-1:0] req_count;

  // Pending-bit service
  logic [NUM_FUNC-1:0] svc_fn_ready;
  logic [NUM_FUNC-1:0] svc_fn_ready_q;
  logic [NUM_FUNC-1:0] svc_upper;
  logic svc_pick_valid;
  logic [FUNC_W-1:0] svc_pick;
  logic svc_fn_ok;
  logic svc_issue;
  logic svc_valid_q;
  logic [FUNC_W-1:0] svc_func_q;
  logic [NUM_VEC-1:0] svc_vectors;
  logic svc_has_vector;
  logic [VEC_W-1:0] svc_vector;
  logic [FUNC_W-1:0] svc_rr_q;

  // Message read pipeline
  logic msg_issue;
  logic msg_issue_from_req;
  logic msg_valid_r1;
  logic msg_from_req_r1;
  msix_req_t msg_req_r1;
  logic msg_fn_live_r1;
  logic [ENTRY_W-1:0] msg_index;
  logic msg_vec_mask_next;
  logic msg_vec_mask_r1;
  logic msg_masked_r1;
  logic msg_send_r1;
  logic msg_repend_r1;
  logic msg_drop_r1;

  // Output queue
  msix_msg_t out_push;
  msix_msg_t out_head;
  // Space is reserved when the read is issued, so the push never finds the queue full
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;

  // Coalescing
  logic coal_req;
  logic [NUM_FUNC-1:0][NUM_VEC-1:0] armed_q;
  logic [NUM_FUNC-1:0][NUM_VEC-1:0] due_q;
  logic [TICK_W-1:0] tick_count_q;
  logic tick;
  logic [STAMP_W-1:0] stamp_now_q;

  // Counting stage a1
  logic a1_valid_q;
  logic [FUNC_W-1:0] a1_func_q;
  logic [VEC_W-1:0] a1_vector_q;
  logic [ENTRY_W-1:0] a1_index;
  logic [COUNT_WORD_W-1:0] a1_word;
  logic [LANE_W-1:0] a1_lane;
  logic [COUNT_LANES-1:0][7:0] count_rd_data;
  logic [COUNT_LANES-1:0][7:0] a1_count_word;
  logic [COUNT_LANES-1:0][7:0] count_wr_data;
  logic [7:0] a1_count_old;
  logic a1_armed;
  logic [7:0] a1_count_new;
  logic a1_release;
  logic a1_count_wr;
  logic count_fwd_valid_q;
  logic [COUNT_WORD_W-1:0] count_fwd_word_q;
  logic [COUNT_LANES-1:0][7:0] count_fwd_data_q;

  // Scan stage c1
  logic [ENTRY_W-1:0] scan_index_q;
  logic [FUNC_W-1:0] scan_func;
  logic [VEC_W-1:0] scan_vector;
  logic scan_armed_next;
  logic [ENTRY_W-1:0] c1_index_q;
  logic c1_armed_q;
  logic c1_coal_off_q;
  logic [15:0] c1_time_q;
  logic [STAMP_W-1:0] stamp_rd_data;
  logic [STAMP_W-1:0] c1_stamp;
  logic c1_expired;
  logic c1_release;
  logic stamp_fwd_valid_q;
  logic [STAMP_W-1:0] stamp_fwd_data_q;

  // Busy counters
  logic [NUM_FUNC-1:0][BUSY_W-1:0] busy_count_q;

  // Table RAM
  bnv_ram_1r1w #(
      .DEPTH(NUM_ENTRY),
      .WIDTH($bits(msix_entry_t))
  ) u_table (
      .clk(clk),
      .rd_en(table_rd_en),
      .rd_addr(table_rd_addr),
      .rd_data(table_rd_data),
      .wr_en(table_wr_en),
      .wr_addr(table_wr_addr),
      .wr_data(table_wr_data)
  );

  // Host decode
  assign host_is_table = (regs_cpl_msix.addr >= BAR_MSIX_TABLE) && (regs_cpl_msix.addr < TABLE_END);
  assign host_is_pba = (regs_cpl_msix.addr[BAR_ADDR_W-1:3] == BAR_MSIX_PBA[BAR_ADDR_W-1:3]);
  assign host_index = ENTRY_W'({regs_cpl_msix.func, regs_cpl_msix.addr[VEC_W+3:4]});

  // Read port: host first, messages in free cycles
  assign msg_issue = !(regs_cpl_msix_valid && host_is_table) &&
      (32'(out_count) + 32'(msg_valid_r1) < OUT_DEPTH) && (req_pop_valid || svc_has_vector);
  assign msg_issue_from_req = msg_issue && req_pop_valid;
  assign svc_issue = msg_issue && !req_pop_valid;
  assign req_pop_ready = msg_issue_from_req;

  always_comb begin
    table_rd_en   = 1'b0;
    table_rd_addr = '0;
    if (regs_cpl_msix_valid && host_is_table) begin
      table_rd_en   = 1'b1;
      table_rd_addr = host_index;
    end else if (msg_issue_from_req) begin
      table_rd_en   = 1'b1;
      table_rd_addr = ENTRY_W'({req_head.func, req_head.vector});
    end else if (msg_issue) begin
      table_rd_en   = 1'b1;
      table_rd_addr = ENTRY_W'({svc_func_q, svc_vector});
    end
  end

  // Forward the write of the previous cycle, which the RAM read did not see
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_wr_valid_q <= 1'b0;
    end else begin
      fwd_wr_valid_q <= table_wr_en;
    end
  end

  // The entry's valid bit is looked up with the read and includes this cycle's host write and
  // function clear, so the 2,048-way select stays off the read data path
  assign rd_valid_next = !(life_cpl_clear_valid && life_cpl_clear_msix &&
      (life_cpl_clear_func == FUNC_W'(table_rd_addr >> VEC_W))) &&
      (entry_valid_q[table_rd_addr] || (host_write_m1 && (host_index_m1 == table_rd_addr)));

  always_ff @(posedge clk) begin
    if (table_rd_en) begin
      fwd_rd_addr_q <= table_rd_addr;
      rd_valid_q <= rd_valid_next;
    end
    if (table_wr_en) begin
      fwd_wr_addr_q <= table_wr_addr;
      fwd_wr_data_q <= table_wr_data;
    end
  end

  always_comb begin
    rd_entry = table_rd_data;
    if (fwd_wr_valid_q && (fwd_wr_addr_q == fwd_rd_addr_q)) begin
      rd_entry = fwd_wr_data_q;
    end
    if (!rd_valid_q) begin
      rd_entry = ENTRY_RESET;
    end
  end

  // Host stage m1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_valid_m1 <= 1'b0;
    end else begin
      host_valid_m1 <= regs_cpl_msix_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (regs_cpl_msix_valid) begin
      host_req_m1 <= regs_cpl_msix;
      host_is_table_m1 <= host_is_table;
      host_is_pba_m1 <= host_is_pba;
      host_index_m1 <= host_index;
    end
  end

  assign host_old_m1 = rd_entry;
  assign host_old_qword_m1 = host_req_m1.addr[3] ? {host_old_m1.control, host_old_m1.data} :
      {host_old_m1.addr_hi, host_old_m1.addr_lo};

  always_comb begin
    host_new_qword_m1 = host_old_qword_m1;
    for (int b = 0; b < 8; b++) begin
      if (host_req_m1.byte_en[b]) begin
        host_new_qword_m1[8*b+:8] = host_req_m1.data[8*b+:8];
      end
    end
    host_new_m1 = host_old_m1;
    if (host_req_m1.addr[3]) begin
      host_new_m1.control = {31'b0, host_new_qword_m1[32]};
      host_new_m1.data = host_new_qword_m1[31:0];
    end else begin
      host_new_m1.addr_hi = host_new_qword_m1[63:32];
      host_new_m1.addr_lo = {host_new_qword_m1[31:2], 2'b00};
    end
  end

  assign host_write_m1 = host_valid_m1 && host_req_m1.write && !host_req_m1.bad && host_is_table_m1;
  assign table_wr_en = host_write_m1;
  assign table_wr_addr = host_index_m1;
  assign table_wr_data = host_new_m1;

  // Read data in request order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_valid_q <= 1'b0;
    end else begin
      rdata_valid_q <= host_valid_m1 && !host_req_m1.write;
    end
  end

  always_ff @(posedge clk) begin
    if (host_valid_m1 && !host_req_m1.write) begin
      if (host_req_m1.bad) begin
        rdata_q <= '0;
      end else if (host_is_table_m1) begin
        rdata_q <= host_old_qword_m1;
      end else if (host_is_pba_m1) begin
        rdata_q <= {32'b0, pba_q[host_req_m1.func]};
      end else begin
        rdata_q <= '0;
      end
    end
  end

  assign cpl_regs_msix_rdata_valid = rdata_valid_q;
  assign cpl_regs_msix_rdata = rdata_q;

  // CQE requests are registered before anything looks them up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_valid_q <= 1'b0;
    end else begin
      cqe_valid_q <= cqe_msix_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cqe_msix_req_valid) begin
      cqe_func_q <= cqe_msix_req_func;
      cqe_gen_q <= cqe_msix_req_gen;
      cqe_vector_q <= cqe_msix_req_vector;
      cqe_admin_q <= cqe_msix_req_admin;
    end
  end

  // Message requests. Up to two CQEs may be on their way out of the completion engine and one
  // in the request register.
  assign req_push = '{func: cqe_func_q, gen: cqe_gen_q, vector: cqe_vector_q};
  assign cqe_msix_req_room = 32'(req_count) + 32'(cqe_valid_q) + 2 <= REQ_DEPTH;

  bnv_fifo #(
      .DEPTH(REQ_DEPTH),
      .WIDTH($bits(msix_req_t))
  ) u_req_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cqe_valid_q && !coal_req),
      .push_ready(req_push_ready),
      .push_data(req_push),
      .pop_valid(req_pop_valid),
      .pop_ready(req_pop_ready),
      .pop_data(req_head),
      .count(req_count)
  );

  // Pending-bit service. Ready functions are registered, and one is picked a cycle ahead, round
  // robin after the last one served. The pick is checked again against the live bits.
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      svc_fn_ready[f] = ((|(pba_q[f] & ~vec_mask_q[f]) && !fn_msix_mask[f]) || (|due_q[f])) &&
          fn_msix_en[f] && fn_bme[f] && (life_fn_state[f] != FN_FATAL) &&
          (life_fn_state[f] != FN_RESET);
      svc_upper[f] = svc_fn_ready_q[f] && (FUNC_W'(f) > svc_rr_q);
    end
  end

  always_comb begin
    svc_pick = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (svc_fn_ready_q[f]) begin
        svc_pick = FUNC_W'(f);
      end
    end
    if (|svc_upper) begin
      for (int f = NUM_FUNC - 1; f >= 0; f--) begin
        if (svc_upper[f]) begin
          svc_pick = FUNC_W'(f);
        end
      end
    end
  end

  assign svc_pick_valid = |svc_fn_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_fn_ready_q <= '0;
      svc_valid_q <= 1'b0;
      svc_func_q <= '0;
      svc_rr_q <= '0;
    end else begin
      svc_fn_ready_q <= svc_fn_ready;
      svc_valid_q <= svc_pick_valid && !svc_issue;
      if (svc_pick_valid) begin
        svc_func_q <= svc_pick;
      end
      if (svc_issue) begin
        svc_rr_q <= svc_func_q;
      end
    end
  end

  assign svc_vectors = due_q[svc_func_q] |
      (fn_msix_mask[svc_func_q] ? '0 : (pba_q[svc_func_q] & ~vec_mask_q[svc_func_q]));

  always_comb begin
    svc_vector = '0;
    for (int v = NUM_VEC - 1; v >= 0; v--) begin
      if (svc_vectors[v]) begin
        svc_vector = VEC_W'(v);
      end
    end
  end

  assign svc_fn_ok = fn_msix_en[svc_func_q] && fn_bme[svc_func_q] &&
      (life_fn_state[svc_func_q] != FN_FATAL) && (life_fn_state[svc_func_q] != FN_RESET);
  assign svc_has_vector = svc_valid_q && (|svc_vectors) && svc_fn_ok;

  // Message stage r1: decide on the entry just read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid_r1 <= 1'b0;
    end else begin
      msg_valid_r1 <= msg_issue;
    end
  end

  // The vector mask is looked up with the read, including a host write to it in this cycle
  assign msg_index = msg_issue_from_req ? ENTRY_W'({req_head.func, req_head.vector}) :
      ENTRY_W'({svc_func_q, svc_vector});
  assign msg_vec_mask_next = (life_cpl_clear_valid && life_cpl_clear_msix &&
      (life_cpl_clear_func == FUNC_W'(msg_index >> VEC_W))) ||
      ((host_write_m1 && host_req_m1.addr[3] && (host_index_m1 == msg_index)) ?
      host_new_m1.control[0] : vec_mask_q[msg_index>>VEC_W][VEC_W'(msg_index)]);

  always_ff @(posedge clk) begin
    if (msg_issue) begin
      msg_vec_mask_r1 <= msg_vec_mask_next;
      msg_from_req_r1 <= msg_issue_from_req;
      if (msg_issue_from_req) begin
        msg_req_r1 <= req_head;
      end else begin
        msg_req_r1 <= '{func: svc_func_q, gen: life_fn_gen[svc_func_q], vector: svc_vector};
      end
    end
  end

  assign msg_fn_live_r1 = (msg_req_r1.gen == life_fn_gen[msg_req_r1.func]) &&
      fn_bme[msg_req_r1.func] && (life_fn_state[msg_req_r1.func] != FN_FATAL) &&
      (life_fn_state[msg_req_r1.func] != FN_RESET);
  assign msg_masked_r1 = fn_msix_mask[msg_req_r1.func] || msg_vec_mask_r1;
  assign msg_send_r1 = msg_valid_r1 && msg_fn_live_r1 && fn_msix_en[msg_req_r1.func] &&
      !msg_masked_r1;
  // A pending bit taken by the service and not sent goes back
  assign msg_repend_r1 = msg_valid_r1 && !msg_send_r1 &&
      (msg_from_req_r1 ? (msg_fn_live_r1 && fn_msix_en[msg_req_r1.func]) : 1'b1);
  assign msg_drop_r1 = msg_valid_r1 && !msg_send_r1;

  assign out_push = '{
          func: msg_req_r1.func,
          addr: {rd_entry.addr_hi, rd_entry.addr_lo},
          data: rd_entry.data
      };

  bnv_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(msix_msg_t))
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(msg_send_r1),
      .push_ready(out_push_ready),
      .push_data(out_push),
      .pop_valid(msix_tx_valid),
      .pop_ready(msix_tx_ready),
      .pop_data(out_head),
      .count(out_count)
  );

  assign msix_tx_func = out_head.func;
  assign msix_tx_addr = out_head.addr;
  assign msix_tx_data = out_head.data;

  // Pending and mask bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pba_q <= '0;
      vec_mask_q <= '1;
      entry_valid_q <= '0;
    end else begin
      if (svc_issue) begin
        pba_q[svc_func_q][svc_vector] <= 1'b0;
      end
      if (msg_repend_r1) begin
        pba_q[msg_req_r1.func][msg_req_r1.vector] <= 1'b1;
      end
      if (host_write_m1) begin
        entry_valid_q[host_index_m1] <= 1'b1;
        if (host_req_m1.addr[3]) begin
          vec_mask_q[host_req_m1.func][host_req_m1.addr[VEC_W+3:4]] <= host_new_m1.control[0];
        end
      end
      if (life_cpl_clear_valid && life_cpl_clear_msix) begin
        pba_q[life_cpl_clear_func] <= '0;
        vec_mask_q[life_cpl_clear_func] <= '1;
        for (int v = 0; v < NUM_VEC; v++) begin
          entry_valid_q[ENTRY_W'({life_cpl_clear_func, VEC_W'(v)})] <= 1'b0;
        end
      end
    end
  end

  // Coalescing: which CQEs are counted
  assign coal_req = !cqe_admin_q &&
      ((coal_count[cqe_func_q] != '0) || (coal_time[cqe_func_q] != '0)) &&
      !coal_disable[cqe_func_q][cqe_vector_q] && (cqe_gen_q == life_fn_gen[cqe_func_q]);
  assign tick = (tick_count_q == TICK_W'(COAL_TICK - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      stamp_now_q  <= '0;
    end else begin
      tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
      if (tick) begin
        stamp_now_q <= stamp_now_q + 1'b1;
      end
    end
  end

  // Count RAM, read as the CQE is sent and written back one cycle later. A word holds the
  // counts of eight vectors, and the write-back carries the other seven from the read.
  bnv_ram_1r1w #(
      .DEPTH(COUNT_WORDS),
      .WIDTH(COUNT_LANES * 8)
  ) u_count_ram (
      .clk(clk),
      .rd_en(cqe_valid_q && coal_req),
      .rd_addr(COUNT_WORD_W'({cqe_func_q, cqe_vector_q} >> LANE_W)),
      .rd_data(count_rd_data),
      .wr_en(a1_count_wr),
      .wr_addr(a1_word),
      .wr_data(count_wr_data)
  );

  // Tick of the first counted CQE, read by the scan
  bnv_ram_1r1w #(
      .DEPTH(NUM_ENTRY),
      .WIDTH(STAMP_W)
  ) u_stamp_ram (
      .clk(clk),
      .rd_en(1'b1),
      .rd_addr(scan_index_q),
      .rd_data(stamp_rd_data),
      .wr_en(a1_count_wr && !a1_armed),
      .wr_addr(a1_index),
      .wr_data(stamp_now_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
      count_fwd_valid_q <= 1'b0;
      stamp_fwd_valid_q <= 1'b0;
      scan_index_q <= '0;
      c1_armed_q <= 1'b0;
    end else begin
      c1_armed_q <= scan_armed_next;
      a1_valid_q <= cqe_valid_q && coal_req;
      count_fwd_valid_q <= a1_count_wr;
      stamp_fwd_valid_q <= a1_count_wr && !a1_armed && (a1_index == scan_index_q);
      scan_index_q <= scan_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cqe_valid_q && coal_req) begin
      a1_func_q   <= cqe_func_q;
      a1_vector_q <= cqe_vector_q;
    end
    if (a1_count_wr) begin
      count_fwd_word_q <= a1_word;
      count_fwd_data_q <= count_wr_data;
    end
    if (a1_count_wr && !a1_armed) begin
      stamp_fwd_data_q <= stamp_now_q;
    end
    c1_index_q <= scan_index_q;
    c1_coal_off_q <= ((coal_count[scan_func] == '0) && (coal_time[scan_func] == '0)) ||
        coal_disable[scan_func][scan_vector];
    c1_time_q <= coal_time[scan_func];
  end

  // Stage a1: count, and release at the threshold. A vector that the scan releases in this
  // cycle already covers the CQE, so the CQE is not counted again.
  assign a1_index = ENTRY_W'({a1_func_q, a1_vector_q});
  assign a1_word = COUNT_WORD_W'(a1_index >> LANE_W);
  assign a1_lane = LANE_W'(a1_index);
  assign a1_count_word = (count_fwd_valid_q && (count_fwd_word_q == a1_word)) ?
      count_fwd_data_q : count_rd_data;
  assign a1_count_old = a1_count_word[a1_lane];
  assign a1_armed = armed_q[a1_func_q][a1_vector_q];
  assign a1_count_new = !a1_armed ? 8'd1 : (a1_count_old == 8'hff) ? 8'hff : a1_count_old + 1'b1;
  assign a1_release = a1_valid_q && !(c1_release && (c1_index_q == a1_index)) &&
      (coal_count[a1_func_q] != '0) && (a1_count_new >= coal_count[a1_func_q]);
  assign a1_count_wr = a1_valid_q && !(c1_release && (c1_index_q == a1_index)) && !a1_release;

  always_comb begin
    count_wr_data = a1_count_word;
    count_wr_data[a1_lane] = a1_count_new;
  end

  // Scan settings are read a cycle ahead. The armed bit includes this cycle's count, release
  // and function clear, which the stage c1 flop would otherwise miss.
  assign scan_func = FUNC_W'(scan_index_q >> VEC_W);
  assign scan_vector = VEC_W'(scan_index_q);

  always_comb begin
    scan_armed_next = armed_q[scan_func][scan_vector];
    if ((a1_count_wr || a1_release) && (a1_index == scan_index_q)) begin
      scan_armed_next = a1_count_wr;
    end
    if (life_cpl_clear_valid && (life_cpl_clear_func == scan_func)) begin
      scan_armed_next = 1'b0;
    end
  end

  // Stage c1: release a counting vector whose time is up or whose coalescing was turned off
  assign c1_stamp = stamp_fwd_valid_q ? stamp_fwd_data_q : stamp_rd_data;
  assign c1_expired = (c1_time_q != '0) && ((stamp_now_q - c1_stamp) >= STAMP_W'(c1_time_q));
  assign c1_release = c1_armed_q && (c1_coal_off_q || c1_expired);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
      due_q   <= '0;
    end else begin
      if (a1_count_wr) begin
        armed_q[a1_func_q][a1_vector_q] <= 1'b1;
      end
      if (a1_release) begin
        armed_q[a1_func_q][a1_vector_q] <= 1'b0;
        due_q[a1_func_q][a1_vector_q]   <= 1'b1;
      end
      if (c1_release) begin
        armed_q[c1_index_q>>VEC_W][VEC_W'(c1_index_q)] <= 1'b0;
        due_q[c1_index_q>>VEC_W][VEC_W'(c1_index_q)]   <= 1'b1;
      end
      if (svc_issue) begin
        due_q[svc_func_q][svc_vector] <= 1'b0;
      end
      if (life_cpl_clear_valid) begin
        armed_q[life_cpl_clear_func] <= '0;
        due_q[life_cpl_clear_func]   <= '0;
      end
    end
  end

  // Items held per function, for the reset drain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        busy_count_q[f] <= busy_count_q[f]
            + BUSY_W'(cqe_valid_q && !coal_req && (cqe_func_q == FUNC_W'(f)))
            - BUSY_W'(msg_drop_r1 && msg_from_req_r1 && (msg_req_r1.func == FUNC_W'(f)))
            - BUSY_W'(msix_tx_valid && msix_tx_ready && (out_head.func == FUNC_W'(f)))
            + BUSY_W'(msg_send_r1 && !msg_from_req_r1 && (msg_req_r1.func == FUNC_W'(f)));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      msix_fn_busy[f] = (busy_count_q[f] != '0) || (cqe_valid_q && (cqe_func_q == FUNC_W'(f)));
    end
  end

endmodule
