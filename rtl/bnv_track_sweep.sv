// Tracker sweep. It walks every tag once per lap and passes an entry to the
// entry pipeline only when its function or SQ is being aborted or its command
// may have timed out, plus the last tag of each lap, which marks the lap
// boundary. The pipeline re-checks each entry against its own copy. A visit
// that has waited a cycle wins the next pipeline slot from the other sources.
module bnv_track_sweep
  import bnv_pkg::*;
#(
    parameter  int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter  int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG,
    parameter  int unsigned STAMP_W  = 17,
    localparam int unsigned TADDR_W  = $clog2(NUM_TAG)
) (
    input logic clk,
    input logic rst_n,

    // Entry copy, written at allocation and by the reset fill
    input logic sweep_wr_en,
    input logic [TAG_W-1:0] sweep_wr_tag,
    input logic [FUNC_W-1:0] sweep_wr_func,
    input logic [QID_W-1:0] sweep_wr_sqid,
    input logic [STAMP_W-1:0] sweep_wr_stamp,

    // Filters
    input logic sweep_run,
    input logic [NUM_FUNC-1:0] abort_fn_active,
    input logic abort_sq_active,
    input logic [QID_W-1:0] abort_sq_sqid,
    input logic [NUM_FUNC-1:0][15:0] fn_cmd_timeout,
    input logic [STAMP_W-1:0] unit_now,

    // Visit toward the entry pipeline, urgent once it has waited a cycle
    output logic sweep_valid,
    output logic sweep_urgent,
    input logic sweep_ready,
    output logic [TAG_W-1:0] sweep_tag,
    output logic sweep_lap_end,

    // Mark of the SQ scope, passed on when the sweep is back at the tag it held when armed
    input logic sweep_mark_arm,
    output logic sweep_mark
);

  typedef struct packed {
    logic [FUNC_W-1:0]  func;
    logic [QID_W-1:0]   sqid;
    logic [STAMP_W-1:0] stamp;
  } sweep_entry_t;

  logic [TADDR_W-1:0] ptr_q;
  logic s1_valid_q;
  logic [TADDR_W-1:0] s1_tag_q;
  logic s1_fwd_q;
  sweep_entry_t s1_fwd_data_q;
  sweep_entry_t rd_data;
  sweep_entry_t wr_data;
  sweep_entry_t s1_entry;
  logic [STAMP_W-1:0] s1_elapsed;
  logic s1_scope_hit;
  logic s1_timeout_hit;
  logic s1_lap_end;
  logic s1_mark;
  logic mark_armed_q;
  logic mark_moved_q;
  logic [TADDR_W-1:0] mark_tag_q;
  logic s2_mark_q;
  logic s1_need;
  logic s2_valid_q;
  logic [TADDR_W-1:0] s2_tag_q;
  logic s2_lap_end_q;
  logic s2_load;
  logic s2_waited_q;
  logic advance;

  assign wr_data.func  = sweep_wr_func;
  assign wr_data.sqid  = sweep_wr_sqid;
  assign wr_data.stamp = sweep_wr_stamp;

  bnv_ram_1r1w_lane #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(sweep_entry_t)),
      .LANES(16)
  ) u_ram (
      .clk(clk),
      .rd_en(advance),
      .rd_addr(ptr_q),
      .rd_data(rd_data),
      .wr_en(sweep_wr_en),
      .wr_addr(sweep_wr_tag[TADDR_W-1:0]),
      .wr_data(wr_data)
  );

  // Filter
  assign s1_entry = s1_fwd_q ? s1_fwd_data_q : rd_data;
  assign s1_elapsed = unit_now - s1_entry.stamp;
  assign s1_scope_hit = abort_fn_active[s1_entry.func] ||
      (abort_sq_active && (s1_entry.sqid == abort_sq_sqid));
  assign s1_timeout_hit = (fn_cmd_timeout[s1_entry.func] != '0) &&
      (s1_elapsed > STAMP_W'(fn_cmd_timeout[s1_entry.func]));
  assign s1_lap_end = (s1_tag_q == TADDR_W'(NUM_TAG - 1));
  assign s1_mark = mark_armed_q && mark_moved_q && (s1_tag_q == mark_tag_q);
  assign s1_need = s1_valid_q && (s1_scope_hit || s1_timeout_hit || s1_lap_end || s1_mark);

  // A visit waits in a register, so the filter stays off the path to the pipeline's source pick
  assign s2_load = sweep_run && s1_need && (!s2_valid_q || sweep_ready);
  assign advance = sweep_run && (!s1_need || s2_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_tag_q <= '0;
      s2_lap_end_q <= 1'b0;
      s2_mark_q <= 1'b0;
    end else begin
      if (s2_load) begin
        s2_valid_q <= 1'b1;
        s2_tag_q <= s1_tag_q;
        s2_lap_end_q <= s1_lap_end;
        s2_mark_q <= s1_mark;
      end else if (sweep_ready) begin
        s2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_waited_q <= 1'b0;
    end else begin
      s2_waited_q <= s2_valid_q && !sweep_ready;
    end
  end

  assign sweep_valid = s2_valid_q;
  assign sweep_urgent = s2_waited_q;
  assign sweep_tag = TAG_W'(s2_tag_q);
  assign sweep_lap_end = s2_lap_end_q;
  assign sweep_mark = s2_mark_q;

  // Mark: armed at the tag in stage 1, passed on once the pointer has gone round to it again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_armed_q <= 1'b0;
      mark_moved_q <= 1'b0;
      mark_tag_q <= '0;
    end else if (sweep_mark_arm) begin
      mark_armed_q <= 1'b1;
      mark_moved_q <= 1'b0;
      mark_tag_q <= s1_tag_q;
    end else begin
      if (advance) mark_moved_q <= 1'b1;
      if (s2_load && s1_mark) mark_armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= '0;
      s1_valid_q <= 1'b0;
      s1_tag_q <= '0;
      s1_fwd_q <= 1'b0;
    end else if (advance) begin
      ptr_q <= ptr_q + 1'b1;
      s1_valid_q <= 1'b1;
      s1_tag_q <= ptr_q;
      s1_fwd_q <= sweep_wr_en && (sweep_wr_tag[TADDR_W-1:0] == ptr_q);
    end else if (sweep_wr_en && (sweep_wr_tag[TADDR_W-1:0] == s1_tag_q)) begin
      s1_fwd_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance || (sweep_wr_en && (sweep_wr_tag[TADDR_W-1:0] == s1_tag_q))) begin
      s1_fwd_data_q <= wr_data;
    end
  end

endmodule
