// Synchronous FIFO kept in a RAM wrapper, first word visible on the output
// The RAM's registered read data is the output word. A pushed word can be read from the cycle
// after its write, so it shows on the output two cycles after the push, and back-to-back pops
// run at one per cycle because the next read is issued in the cycle of the pop.
module bnv_fifo_ram #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,
    output logic [CNT_W-1:0] count
);

  logic run_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic [CNT_W-1:0] stored_q;
  logic head_valid_q;
  logic push_fire;
  logic pop_fire;
  logic rd_en;

  assign push_ready = run_q && (count_q < CNT_W'(DEPTH));
  assign push_fire = push_valid && push_ready;
  assign pop_valid = head_valid_q;
  assign pop_fire = head_valid_q && pop_ready;
  assign count = count_q;

  // Words written before this cycle and not yet read out
  assign rd_en = (stored_q != '0) && (!head_valid_q || pop_fire);

  bnv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .rd_en(rd_en),
      .rd_addr(rd_ptr_q),
      .rd_data(pop_data),
      .wr_en(push_fire),
      .wr_addr(wr_ptr_q),
      .wr_data(push_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      stored_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (push_fire) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (push_fire != rd_en) begin
        stored_q <= push_fire ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      if (rd_en) begin
        head_valid_q <= 1'b1;
      end else if (pop_fire) begin
        head_valid_q <= 1'b0;
      end
    end
  end

endmodule
