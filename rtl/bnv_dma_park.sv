// Translation ids and park store of the DMA engine.
// Every data translation request takes an id from a pool of 64, and a context that has waited too
// long for its answer, with nothing else in flight, writes its state to the park entry of that id
// and is freed. The answer is kept beside the entry. An answered entry goes back to the next free
// context ahead of new pops, or ends here without a context when its transfer was stopped or its
// translation refused.
module bnv_dma_park
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_ID = 64,
    localparam int unsigned ID_W = $clog2(NUM_ID),
    localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1
) (
    input logic clk,
    input logic rst_n,

    // Id pool
    output logic id_free_valid,
    output logic [ID_W-1:0] id_free,
    input logic id_take,
    input logic [ID_W-1:0] id_take_id,
    input logic atc_dma_rsp_valid,
    input atc_rsp_t atc_dma_rsp,

    // Parking
    output logic park_room,
    input logic park_valid,
    input logic [ID_W-1:0] park_id,
    input dma_park_t park_data,

    // Stops
    input logic track_dma_abort_valid,
    input logic [TAG_W-1:0] track_dma_abort_tag,
    input logic [NUM_FUNC-1:0] fn_reset,
    input logic [NUM_FUNC-1:0] fn_fail,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,

    // Resume into a free context
    input logic ctx_room,
    output logic resume_hold,
    output logic resume_valid,
    output dma_park_t resume_data,
    output logic [PAGE_W-1:0] resume_page,
    output logic resume_at,
    output logic [EPOCH_W-1:0] resume_epoch,

    // End without a context
    output logic end_valid,
    input logic end_ready,
    output xfer_done_t end_done,
    output logic [FUNC_W-1:0] end_func,
    output logic rel_valid,
    input logic rel_ready,
    output epoch_rel_t rel,

    output logic [NUM_FUNC-1:0] fn_wait
);

  localparam int unsigned PARK_LIMIT = NUM_ID - NUM_XCTX;
  localparam int unsigned CNT_W = XCTX_W + 1;

  typedef enum logic [1:0] {
    END_NONE  = 2'd0,
    END_ABORT = 2'd1,
    END_FAIL  = 2'd2
  } end_e;

  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic at;
    logic [EPOCH_W-1:0] epoch;
  } answer_t;

  logic [NUM_ID-1:0] id_used_q;
  logic [NUM_ID-1:0] parked_q;
  logic [NUM_ID-1:0] answered_q;
  logic [NUM_ID-1:0] ok_q;
  end_e [NUM_ID-1:0] end_q;
  logic [NUM_ID-1:0][FUNC_W-1:0] func_q;
  logic [NUM_ID-1:0][TAG_W-1:0] tag_q;
  logic [NUM_FUNC-1:0][CNT_W-1:0] fn_wait_q;
  logic [ID_W:0] park_count_q;

  logic [ID_W-1:0] rsp_id;
  logic rsp_parked;
  logic rsp_ctx;
  logic [NUM_ID-1:0] hit_abort;
  logic [NUM_ID-1:0] hit_fail;
  logic [NUM_ID-1:0] end_pick;
  logic [NUM_ID-1:0] run_pick;
  logic s0_go;
  logic [ID_W-1:0] s0_id;
  logic s1_q;
  logic [ID_W-1:0] s1_id_q;
  logic s1_stop_abort;
  logic s1_stop_fail;
  logic s1_end;
  logic resume_hold_q;
  logic end_valid_q;
  xfer_done_t end_done_q;
  logic [FUNC_W-1:0] end_func_q;
  logic rel_valid_q;
  epoch_rel_t rel_q;
  dma_park_t park_rd_data;
  answer_t answer_wr_data;
  answer_t answer_rd_data;

  function automatic logic [ID_W-1:0] first_id(input logic [NUM_ID-1:0] bits);
    first_id = '0;
    for (int e = NUM_ID - 1; e >= 0; e--) begin
      if (bits[e]) begin
        first_id = ID_W'(e);
      end
    end
  endfunction

  // Id pool
  assign id_free_valid = (id_used_q != '1);
  assign id_free = first_id(~id_used_q);
  assign park_room = (park_count_q < (ID_W + 1)'(PARK_LIMIT));

  // An answer goes to the park entry when its id is parked, else to the context that owns the id
  assign rsp_id = atc_dma_rsp.id[ID_W-1:0];
  assign rsp_parked = atc_dma_rsp_valid && parked_q[rsp_id];
  assign rsp_ctx = atc_dma_rsp_valid && !parked_q[rsp_id];

  // Stops seen by parked entries
  always_comb begin
    for (int unsigned e = 0; e < NUM_ID; e++) begin
      hit_abort[e] = parked_q[e] &&
          ((track_dma_abort_valid && (track_dma_abort_tag == tag_q[e])) ||
           fn_reset[func_q[e][FUNC_IDX_W-1:0]]);
      hit_fail[e] = parked_q[e] && fn_fail[func_q[e][FUNC_IDX_W-1:0]];
      end_pick[e] = parked_q[e] && answered_q[e] && (end_q[e] != END_NONE);
      run_pick[e] = parked_q[e] && answered_q[e] && (end_q[e] == END_NONE);
    end
  end

  // Exit stage 0. One entry at a time, a stopped one first. A resume also needs the queue held
  // since last cycle, so that no pop takes the context that the resume counts on.
  assign s0_go = !s1_q && !end_valid_q && !rel_valid_q &&
      ((end_pick != '0) || ((run_pick != '0) && resume_hold_q && ctx_room));
  assign s0_id = (end_pick != '0) ? first_id(end_pick) : first_id(run_pick);

  assign answer_wr_data.page = atc_dma_rsp.page;
  assign answer_wr_data.at = atc_dma_rsp.at;
  assign answer_wr_data.epoch = atc_dma_rsp.epoch;

  bnv_ram_1r1w #(
      .DEPTH(NUM_ID),
      .WIDTH($bits(dma_park_t))
  ) u_park_ram (
      .clk(clk),
      .rd_en(s0_go),
      .rd_addr(s0_id),
      .rd_data(park_rd_data),
      .wr_en(park_valid),
      .wr_addr(park_id),
      .wr_data(park_data)
  );

  bnv_ram_1r1w #(
      .DEPTH(NUM_ID),
      .WIDTH($bits(answer_t))
  ) u_answer_ram (
      .clk(clk),
      .rd_en(s0_go),
      .rd_addr(s0_id),
      .rd_data(answer_rd_data),
      .wr_en(rsp_parked),
      .wr_addr(rsp_id),
      .wr_data(answer_wr_data)
  );

  // Exit stage 1. Stops of this cycle and a generation that moved on are checked once more here,
  // because the context that a resume fills sees only the stops that come after it.
  assign s1_stop_abort = hit_abort[s1_id_q] ||
      (park_rd_data.xfer.gen != life_fn_gen[func_q[s1_id_q][FUNC_IDX_W-1:0]]);
  assign s1_stop_fail = hit_fail[s1_id_q];
  assign s1_end = s1_q && ((end_q[s1_id_q] != END_NONE) || s1_stop_abort || s1_stop_fail);
  assign resume_valid = s1_q && !s1_end;
  assign resume_data = park_rd_data;
  assign resume_page = answer_rd_data.page;
  assign resume_at = answer_rd_data.at;
  assign resume_epoch = answer_rd_data.epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= 1'b0;
      s1_id_q <= '0;
      resume_hold_q <= 1'b0;
      end_valid_q <= 1'b0;
      end_done_q <= '0;
      end_func_q <= '0;
      rel_valid_q <= 1'b0;
      rel_q <= '0;
    end else begin
      s1_q <= s0_go;
      resume_hold_q <= (run_pick != '0);
      if (s0_go) begin
        s1_id_q <= s0_id;
      end
      if (end_valid_q && end_ready) begin
        end_valid_q <= 1'b0;
      end
      if (rel_valid_q && rel_ready) begin
        rel_valid_q <= 1'b0;
      end

      // The first stop or error keeps its status, and a stop wins a tie
      if (s1_end) begin
        end_valid_q <= 1'b1;
        end_done_q.tag <= park_rd_data.xfer.tag;
        end_func_q <= func_q[s1_id_q];
        if (end_q[s1_id_q] == END_ABORT) begin
          end_done_q.status <= ST_ABORT_REQUESTED;
        end else if (end_q[s1_id_q] == END_FAIL) begin
          end_done_q.status <= ST_DATA_XFER_ERROR;
        end else begin
          end_done_q.status <= s1_stop_abort ? ST_ABORT_REQUESTED : ST_DATA_XFER_ERROR;
        end
        if (ok_q[s1_id_q]) begin
          rel_valid_q <= 1'b1;
          rel_q.func  <= func_q[s1_id_q];
          rel_q.epoch <= answer_rd_data.epoch;
        end
      end
    end
  end

  assign resume_hold = resume_hold_q;
  assign end_valid = end_valid_q;
  assign end_done = end_done_q;
  assign end_func = end_func_q;
  assign rel_valid = rel_valid_q;
  assign rel = rel_q;

  // Entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_used_q <= '0;
      parked_q <= '0;
      answered_q <= '0;
      ok_q <= '0;
      end_q <= '{default: END_NONE};
      func_q <= '0;
      tag_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NUM_ID; e++) begin
        if (id_take && (id_take_id == ID_W'(e))) begin
          id_used_q[e] <= 1'b1;
        end
        if (rsp_ctx && (rsp_id == ID_W'(e))) begin
          id_used_q[e] <= 1'b0;
        end

        if (end_q[e] == END_NONE) begin
          if (hit_abort[e]) begin
            end_q[e] <= END_ABORT;
          end else if (hit_fail[e]) begin
            end_q[e] <= END_FAIL;
          end else if (rsp_parked && (rsp_id == ID_W'(e)) && !atc_dma_rsp.ok) begin
            end_q[e] <= END_FAIL;
          end
        end
        if (rsp_parked && (rsp_id == ID_W'(e))) begin
          answered_q[e] <= 1'b1;
          ok_q[e] <= atc_dma_rsp.ok;
        end

        if (s1_q && (s1_id_q == ID_W'(e))) begin
          parked_q[e] <= 1'b0;
          answered_q[e] <= 1'b0;
          ok_q[e] <= 1'b0;
          id_used_q[e] <= 1'b0;
        end
        if (park_valid && (park_id == ID_W'(e))) begin
          parked_q[e] <= 1'b1;
          answered_q[e] <= 1'b0;
          ok_q[e] <= 1'b0;
          end_q[e] <= END_NONE;
          func_q[e] <= park_data.xfer.func;
          tag_q[e] <= park_data.xfer.tag;
        end
      end
    end
  end

  // Parked transfers per function still waiting for their answer, and the store's fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_wait_q <= '0;
      park_count_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        logic inc;
        logic dec;
        inc = park_valid && (park_data.xfer.func[FUNC_IDX_W-1:0] == FUNC_IDX_W'(f));
        dec = rsp_parked && (func_q[rsp_id][FUNC_IDX_W-1:0] == FUNC_IDX_W'(f));
        if (inc != dec) begin
          fn_wait_q[f] <= inc ? fn_wait_q[f] + 1'b1 : fn_wait_q[f] - 1'b1;
        end
      end
      if (park_valid != s1_q) begin
        park_count_q <= park_valid ? park_count_q + 1'b1 : park_count_q - 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      fn_wait[f] = (fn_wait_q[f] != '0);
    end
  end

endmodule
