// Two-port RAM with a bit write mask, one read and one write port, registered read data
// A read of the address being written in the same cycle returns the old word, so owners forward.
// With BNV_ASAP7_MACROS defined, arrays over 4,096 bits are tiled from the ASAP7 1R1W register
// file macro (128 x 64) with the mask on its write mask pins, and smaller ones stay in flops.
module bnv_ram_1r1w_mask #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_mask,
    input  logic [ WIDTH-1:0] wr_data
);

`ifdef BNV_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int unsigned TILE_DEPTH = 128;
    localparam int unsigned TILE_WIDTH = 64;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] tile_rd_data;
    logic [COLS*TILE_WIDTH-1:0] wr_data_pad;
    logic [COLS*TILE_WIDTH-1:0] wr_mask_pad;
    logic [ROW_W-1:0] rd_row_s1;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;

    assign wr_data_pad = (COLS * TILE_WIDTH)'(wr_data);
    assign wr_mask_pad = (COLS * TILE_WIDTH)'(wr_mask);
    if (ROWS > 1) begin : g_rows
      assign rd_row = rd_addr[ADDR_W-1:7];
      assign wr_row = wr_addr[ADDR_W-1:7];
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // Read row select, aligned with the macro's registered output
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_s1 <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_tile (
            .rclk(clk),
            .wclk(clk),
            .ren_in(rd_en && (rd_row == ROW_W'(row))),
            .raddr_in(7'(rd_addr)),
            .rdata_out(tile_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wen_in(wr_en && (wr_row == ROW_W'(row))),
            .waddr_in(7'(wr_addr)),
            .wdata_in(wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in(wr_mask_pad[col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign rd_data = tile_rd_data[rd_row_s1][WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem_array[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
          if (wr_mask[bit_index]) begin
            mem_array[wr_addr][bit_index] <= wr_data[bit_index];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem_array[rd_addr];
      end
    end
  end

endmodule
