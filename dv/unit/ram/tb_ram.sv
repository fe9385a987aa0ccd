// RAM wrappers tiled from the ASAP7 macro models, and the RAM-backed FIFO, against behavioural references
module tb_ram;

  localparam int unsigned TP_DEPTH = 300;
  localparam int unsigned TP_WIDTH = 70;
  localparam int unsigned SP_DEPTH = 600;
  localparam int unsigned SP_WIDTH = 40;
  localparam int unsigned FIFO_DEPTH = 48;
  localparam int unsigned FIFO_WIDTH = 157;
  localparam int unsigned CYCLES = 20000;
  // Masked RAM and lane RAM, each tiled from macros (big) and in flops (small)
  localparam int unsigned MK_DEPTH = 200;
  localparam int unsigned MK_WIDTH = 90;
  localparam int unsigned MS_DEPTH = 16;
  localparam int unsigned MS_WIDTH = 20;
  localparam int unsigned LN_DEPTH = 4096;
  localparam int unsigned LN_WIDTH = 12;
  localparam int unsigned LN_LANES = 16;
  localparam int unsigned LS_DEPTH = 64;
  localparam int unsigned LS_WIDTH = 5;
  localparam int unsigned LS_LANES = 4;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic tp_rd_en;
  logic [$clog2(TP_DEPTH)-1:0] tp_rd_addr;
  logic [TP_WIDTH-1:0] tp_rd_data;
  logic tp_wr_en;
  logic [$clog2(TP_DEPTH)-1:0] tp_wr_addr;
  logic [TP_WIDTH-1:0] tp_wr_data;

  logic sp_en;
  logic sp_wr_en;
  logic [$clog2(SP_DEPTH)-1:0] sp_addr;
  logic [SP_WIDTH-1:0] sp_wr_data;
  logic [SP_WIDTH-1:0] sp_rd_data;

  logic fifo_push_valid;
  logic fifo_push_ready;
  logic [FIFO_WIDTH-1:0] fifo_push_data;
  logic fifo_pop_valid;
  logic fifo_pop_ready;
  logic [FIFO_WIDTH-1:0] fifo_pop_data;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic rst_n;

  bnv_ram_1r1w #(
      .DEPTH(TP_DEPTH),
      .WIDTH(TP_WIDTH)
  ) u_tp (
      .clk(clk),
      .rd_en(tp_rd_en),
      .rd_addr(tp_rd_addr),
      .rd_data(tp_rd_data),
      .wr_en(tp_wr_en),
      .wr_addr(tp_wr_addr),
      .wr_data(tp_wr_data)
  );

  bnv_ram_1p #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDTH)
  ) u_sp (
      .clk(clk),
      .en(sp_en),
      .wr_en(sp_wr_en),
      .addr(sp_addr),
      .wr_data(sp_wr_data),
      .rd_data(sp_rd_data)
  );

  bnv_fifo_ram #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_WIDTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(fifo_push_valid),
      .push_ready(fifo_push_ready),
      .push_data(fifo_push_data),
      .pop_valid(fifo_pop_valid),
      .pop_ready(fifo_pop_ready),
      .pop_data(fifo_pop_data),
      .count(fifo_count)
  );


  // One read and one write port per RAM under test, driven and checked alike
  typedef struct {
    bit rd_en;
    int unsigned rd_addr;
    bit wr_en;
    int unsigned wr_addr;
    logic [127:0] wr_mask;
    logic [127:0] wr_data;
  } port_req_t;

  logic mk_rd_en;
  logic [$clog2(MK_DEPTH)-1:0] mk_rd_addr;
  logic [MK_WIDTH-1:0] mk_rd_data;
  logic mk_wr_en;
  logic [$clog2(MK_DEPTH)-1:0] mk_wr_addr;
  logic [MK_WIDTH-1:0] mk_wr_mask;
  logic [MK_WIDTH-1:0] mk_wr_data;

  logic ms_rd_en;
  logic [$clog2(MS_DEPTH)-1:0] ms_rd_addr;
  logic [MS_WIDTH-1:0] ms_rd_data;
  logic ms_wr_en;
  logic [$clog2(MS_DEPTH)-1:0] ms_wr_addr;
  logic [MS_WIDTH-1:0] ms_wr_mask;
  logic [MS_WIDTH-1:0] ms_wr_data;

  logic ln_rd_en;
  logic [$clog2(LN_DEPTH)-1:0] ln_rd_addr;
  logic [LN_WIDTH-1:0] ln_rd_data;
  logic ln_wr_en;
  logic [$clog2(LN_DEPTH)-1:0] ln_wr_addr;
  logic [LN_WIDTH-1:0] ln_wr_data;

  logic ls_rd_en;
  logic [$clog2(LS_DEPTH)-1:0] ls_rd_addr;
  logic [LS_WIDTH-1:0] ls_rd_data;
  logic ls_wr_en;
  logic [$clog2(LS_DEPTH)-1:0] ls_wr_addr;
  logic [LS_WIDTH-1:0] ls_wr_data;

  bnv_ram_1r1w_mask #(
      .DEPTH(MK_DEPTH),
      .WIDTH(MK_WIDTH)
  ) u_mask (
      .clk(clk),
      .rd_en(mk_rd_en),
      .rd_addr(mk_rd_addr),
      .rd_data(mk_rd_data),
      .wr_en(mk_wr_en),
      .wr_addr(mk_wr_addr),
      .wr_mask(mk_wr_mask),
      .wr_data(mk_wr_data)
  );

  bnv_ram_1r1w_mask #(
      .DEPTH(MS_DEPTH),
      .WIDTH(MS_WIDTH)
  ) u_mask_small (
      .clk(clk),
      .rd_en(ms_rd_en),
      .rd_addr(ms_rd_addr),
      .rd_data(ms_rd_data),
      .wr_en(ms_wr_en),
      .wr_addr(ms_wr_addr),
      .wr_mask(ms_wr_mask),
      .wr_data(ms_wr_data)
  );

  bnv_ram_1r1w_lane #(
      .DEPTH(LN_DEPTH),
      .WIDTH(LN_WIDTH),
      .LANES(LN_LANES)
  ) u_lane (
      .clk(clk),
      .rd_en(ln_rd_en),
      .rd_addr(ln_rd_addr),
      .rd_data(ln_rd_data),
      .wr_en(ln_wr_en),
      .wr_addr(ln_wr_addr),
      .wr_data(ln_wr_data)
  );

  bnv_ram_1r1w_lane #(
      .DEPTH(LS_DEPTH),
      .WIDTH(LS_WIDTH),
      .LANES(LS_LANES)
  ) u_lane_small (
      .clk(clk),
      .rd_en(ls_rd_en),
      .rd_addr(ls_rd_addr),
      .rd_data(ls_rd_data),
      .wr_en(ls_wr_en),
      .wr_addr(ls_wr_addr),
      .wr_data(ls_wr_data)
  );

  // Behavioural references, one word per address with a known flag per bit
  logic [127:0] ref_mem[4][LN_DEPTH];
  logic [127:0] ref_known[4][LN_DEPTH];
  logic [127:0] ref_expect[4];
  logic [127:0] ref_expect_known[4];
  bit ref_check[4];
  int unsigned port_reads[4];
  int unsigned port_same_addr[4];
  int unsigned port_after_write[4];
  int unsigned port_last_wr[4];
  bit port_last_wr_en[4];

  localparam int unsigned PORT_DEPTH[4] = '{MK_DEPTH, MS_DEPTH, LN_DEPTH, LS_DEPTH};
  localparam int unsigned PORT_WIDTH[4] = '{MK_WIDTH, MS_WIDTH, LN_WIDTH, LS_WIDTH};
  localparam int unsigned PORT_LANES[4] = '{1, 1, LN_LANES, LS_LANES};
  localparam string PORT_NAME[4] = '{"mask", "mask_small", "lane", "lane_small"};

  function automatic logic [127:0] width_mask(int unsigned width);
    return (width >= 128) ? '1 : ((128'(1) << width) - 1);
  endfunction

  // Stimulus of one RAM for one cycle. random: any mix. same_addr: the read follows the last
  // write's address, alternately in the same cycle as the next write to it and one cycle after.
  // back_to_back: both ports busy every cycle, walking the addresses so that neighbouring lanes
  // of one word are written on consecutive cycles, and reading one to three cycles behind.
  function automatic port_req_t make_req(int unsigned p, string mode, int unsigned cycle);
    port_req_t r;
    int unsigned depth;
    depth = PORT_DEPTH[p];
    r.wr_mask = (p < 2) ? (($urandom_range(0, 3) == 0) ? '1 : {$urandom, $urandom, $urandom,
        $urandom}) : '1;
    r.wr_data = {$urandom, $urandom, $urandom, $urandom};
    unique case (mode)
      "same_addr": begin
        r.rd_en = 1'b1;
        r.wr_en = 1'b1;
        r.wr_addr = (cycle % 2 == 0) ? $urandom_range(0, depth - 1) : port_last_wr[p];
        r.rd_addr = port_last_wr[p];
      end
      "back_to_back": begin
        r.rd_en = 1'b1;
        r.wr_en = 1'b1;
        r.wr_addr = cycle % depth;
        r.rd_addr = (cycle + 2 * depth - 1 - cycle % 3) % depth;
      end
      default: begin
        r.rd_en = ($urandom_range(0, 3) != 0);
        r.wr_en = ($urandom_range(0, 1) != 0);
        r.wr_addr = $urandom_range(0, depth - 1);
        r.rd_addr = ($urandom_range(0, 7) == 0) ? r.wr_addr : $urandom_range(0, depth - 1);
      end
    endcase
    return r;
  endfunction

  // Record what a read issued now must return in the next cycle, then apply the write
  function automatic void model_req(int unsigned p, port_req_t r);
    logic [127:0] wmask;
    wmask = r.wr_mask & width_mask(PORT_WIDTH[p]);
    ref_check[p] = r.rd_en && (ref_known[p][r.rd_addr] != '0);
    ref_expect[p] = ref_mem[p][r.rd_addr];
    ref_expect_known[p] = ref_known[p][r.rd_addr];
    if (r.rd_en) begin
      port_reads[p]++;
      if (r.wr_en && (r.wr_addr == r.rd_addr)) port_same_addr[p]++;
      if (port_last_wr_en[p] && (port_last_wr[p] == r.rd_addr)) port_after_write[p]++;
    end
    port_last_wr_en[p] = r.wr_en;
    if (r.wr_en) begin
      ref_mem[p][r.wr_addr] = (ref_mem[p][r.wr_addr] & ~wmask) | (r.wr_data & wmask);
      ref_known[p][r.wr_addr] = ref_known[p][r.wr_addr] | wmask;
      port_last_wr[p] = r.wr_addr;
    end
  endfunction

  logic [TP_WIDTH-1:0] tp_ref[TP_DEPTH];
  logic [SP_WIDTH-1:0] sp_ref[SP_DEPTH];
  bit tp_known[TP_DEPTH];
  bit sp_known[SP_DEPTH];

  function automatic logic [127:0] rand128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  initial begin
    string test_name;
    int seed;
    int errors = 0;
    int checks = 0;
    logic [TP_WIDTH-1:0] tp_expect;
    logic [SP_WIDTH-1:0] sp_expect;
    bit tp_check;
    bit sp_check;
    logic [FIFO_WIDTH-1:0] fifo_ref[$];
    logic [$clog2(TP_DEPTH)-1:0] tp_last_wr;
    int fifo_pops = 0;
    int fifo_full_seen = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    begin
      string seed_name;
      if ($value$plusargs("seed=%s", seed_name)) begin
        seed = 17;
        foreach (seed_name[i]) seed = seed * 31 + seed_name[i];
      end
    end
    void'($urandom(seed));

    tp_rd_en = 0;
    tp_wr_en = 0;
    tp_last_wr = '0;
    mk_rd_en = 0;
    mk_wr_en = 0;
    ms_rd_en = 0;
    ms_wr_en = 0;
    ln_rd_en = 0;
    ln_wr_en = 0;
    ls_rd_en = 0;
    ls_wr_en = 0;
    for (int p = 0; p < 4; p++) begin
      ref_check[p] = 0;
      port_reads[p] = 0;
      port_same_addr[p] = 0;
      port_after_write[p] = 0;
      port_last_wr[p] = 0;
      port_last_wr_en[p] = 0;
      for (int a = 0; a < LN_DEPTH; a++) ref_known[p][a] = '0;
    end
    sp_en = 0;
    sp_wr_en = 0;
    tp_check = 0;
    sp_check = 0;
    fifo_push_valid = 0;
    fifo_pop_ready = 0;
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // FIFO transfers of this edge against the queue model
      if (fifo_pop_valid && fifo_pop_ready) begin
        checks++;
        fifo_pops++;
        if (fifo_ref.size() == 0 || fifo_pop_data !== fifo_ref[0]) begin
          errors++;
          $display("fifo mismatch: expected %h seen %h", fifo_ref.size() ? fifo_ref[0] : 'x,
                   fifo_pop_data);
        end
        if (fifo_ref.size() != 0) void'(fifo_ref.pop_front());
      end
      if (fifo_push_valid && fifo_push_ready) fifo_ref.push_back(fifo_push_data);
      if (fifo_count == FIFO_DEPTH) fifo_full_seen++;
      @(negedge clk);
      if (fifo_count != fifo_ref.size()) begin
        errors++;
        $display("fifo count %0d, expected %0d", fifo_count, fifo_ref.size());
      end

      // A queued word is at the head from the cycle after its push
      checks++;
      if (fifo_pop_valid !== (fifo_ref.size() != 0) ||
          (fifo_ref.size() != 0 && fifo_pop_data !== fifo_ref[0])) begin
        errors++;
        $display("fifo head: valid %b data %h, expected %0d queued with %h at the head",
                 fifo_pop_valid, fifo_pop_data, fifo_ref.size(),
                 fifo_ref.size() ? fifo_ref[0] : 'x);
      end

      // Phases of mostly push and mostly pop, so the FIFO fills and drains
      fifo_push_valid = ($urandom_range(0, 9) < (((cycle / 500) % 2) ? 3 : 8));
      fifo_push_data = FIFO_WIDTH'({rand128(), rand128()});
      fifo_pop_ready = ($urandom_range(0, 9) < (((cycle / 500) % 2) ? 9 : 4));

      // Masked and lane RAMs: compare last cycle's reads, then drive this cycle's requests
      for (int p = 0; p < 4; p++) begin
        logic [127:0] seen;
        port_req_t r;
        unique case (p)
          0: seen = 128'(mk_rd_data);
          1: seen = 128'(ms_rd_data);
          2: seen = 128'(ln_rd_data);
          default: seen = 128'(ls_rd_data);
        endcase
        if (ref_check[p]) begin
          checks++;
          if (((seen ^ ref_expect[p]) & ref_expect_known[p]) != '0) begin
            errors++;
            $display("%s mismatch: expected %h seen %h (known bits %h)", PORT_NAME[p],
                     ref_expect[p], seen, ref_expect_known[p]);
          end
        end
        r = make_req(p, test_name, cycle);
        model_req(p, r);
        unique case (p)
          0: begin
            mk_rd_en = r.rd_en;
            mk_rd_addr = $bits(mk_rd_addr)'(r.rd_addr);
            mk_wr_en = r.wr_en;
            mk_wr_addr = $bits(mk_wr_addr)'(r.wr_addr);
            mk_wr_mask = MK_WIDTH'(r.wr_mask);
            mk_wr_data = MK_WIDTH'(r.wr_data);
          end
          1: begin
            ms_rd_en = r.rd_en;
            ms_rd_addr = $bits(ms_rd_addr)'(r.rd_addr);
            ms_wr_en = r.wr_en;
            ms_wr_addr = $bits(ms_wr_addr)'(r.wr_addr);
            ms_wr_mask = MS_WIDTH'(r.wr_mask);
            ms_wr_data = MS_WIDTH'(r.wr_data);
          end
          2: begin
            ln_rd_en = r.rd_en;
            ln_rd_addr = $bits(ln_rd_addr)'(r.rd_addr);
            ln_wr_en = r.wr_en;
            ln_wr_addr = $bits(ln_wr_addr)'(r.wr_addr);
            ln_wr_data = LN_WIDTH'(r.wr_data);
          end
          default: begin
            ls_rd_en = r.rd_en;
            ls_rd_addr = $bits(ls_rd_addr)'(r.rd_addr);
            ls_wr_en = r.wr_en;
            ls_wr_addr = $bits(ls_wr_addr)'(r.wr_addr);
            ls_wr_data = LS_WIDTH'(r.wr_data);
          end
        endcase
      end

      // compare the reads issued in the previous cycle
      if (tp_check) begin
        checks++;
        if (tp_rd_data !== tp_expect) begin
          errors++;
          $display("1r1w mismatch: expected %h seen %h", tp_expect, tp_rd_data);
        end
      end
      if (sp_check) begin
        checks++;
        if (sp_rd_data !== sp_expect) begin
          errors++;
          $display("1p mismatch: expected %h seen %h", sp_expect, sp_rd_data);
        end
      end

      // new requests, with reads and writes to one address in one cycle included
      tp_rd_en   = ($urandom_range(0, 3) != 0);
      tp_wr_en   = ($urandom_range(0, 1) != 0);
      tp_wr_addr = $urandom_range(0, TP_DEPTH - 1);
      tp_rd_addr = ($urandom_range(0, 7) == 0) ? tp_wr_addr : $urandom_range(0, TP_DEPTH - 1);
      if (test_name == "same_addr") begin
        tp_rd_en = 1'b1;
        tp_wr_en = 1'b1;
        tp_rd_addr = tp_last_wr;
        if (cycle % 2 != 0) tp_wr_addr = tp_last_wr;
      end else if (test_name == "back_to_back") begin
        tp_rd_en = 1'b1;
        tp_wr_en = 1'b1;
        tp_wr_addr = $bits(tp_wr_addr)'(cycle % TP_DEPTH);
        tp_rd_addr = $bits(tp_rd_addr)'((cycle + 2 * TP_DEPTH - 1 - cycle % 3) % TP_DEPTH);
      end
      if (tp_wr_en) tp_last_wr = tp_wr_addr;
      tp_wr_data = TP_WIDTH'(rand128());
      tp_check   = tp_rd_en && tp_known[tp_rd_addr];
      tp_expect  = tp_ref[tp_rd_addr];
      if (tp_wr_en) begin
        tp_ref[tp_wr_addr]   = tp_wr_data;
        tp_known[tp_wr_addr] = 1'b1;
      end

      sp_en = ($urandom_range(0, 3) != 0);
      sp_wr_en = ($urandom_range(0, 1) != 0);
      sp_addr = $urandom_range(0, SP_DEPTH - 1);
      sp_wr_data = SP_WIDTH'(rand128());
      sp_check = sp_en && !sp_wr_en && sp_known[sp_addr];
      sp_expect = sp_ref[sp_addr];
      if (sp_en && sp_wr_en) begin
        sp_ref[sp_addr]   = sp_wr_data;
        sp_known[sp_addr] = 1'b1;
      end
    end

    if (fifo_pops < CYCLES / 4 || fifo_full_seen == 0) begin
      errors++;
      $display("fifo exercised too little: %0d pops, full in %0d cycles", fifo_pops,
               fifo_full_seen);
    end
    // Every port saw the accesses its case is about
    for (int p = 0; p < 4; p++) begin
      $display("%s: %0d reads, %0d with a write to the same address, %0d right after one",
               PORT_NAME[p], port_reads[p], port_same_addr[p], port_after_write[p]);
      if (port_reads[p] < CYCLES / 2 ||
          (test_name == "same_addr" && (port_same_addr[p] < CYCLES / 4 ||
                                        port_after_write[p] < CYCLES / 2)) ||
          (test_name == "back_to_back" && port_after_write[p] < CYCLES / 4)) begin
        errors++;
        $display("%s exercised too little", PORT_NAME[p]);
      end
    end
    if (errors == 0 && checks > CYCLES) begin
      $display("TEST PASSED: %s (%0d reads compared)", test_name, checks);
    end else begin
      $display("TEST FAILED: %s: %0d mismatches in %0d reads", test_name, errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
