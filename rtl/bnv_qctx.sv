// Queue context store: SQ and CQ configuration for every global queue, the admin pair setup on
// enable, and the hardware Create and Delete I/O SQ and CQ commands. One engine runs one request
// at a time, because queue creation and deletion have no throughput target. Every change is
// announced to the owners of the queue state with an init event, and the engine waits for all
// four acknowledgements before it moves on, so no owner ever sees two events in flight.
module bnv_qctx
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL
) (
    input logic clk,
    input logic rst_n,
    input logic life_qctx_req_valid,
    output logic life_qctx_req_ready,
    input life_q_req_t life_qctx_req,
    input logic life_qctx_req_pend,
    output logic qctx_life_done_valid,
    output logic qctx_life_done_ok,
    input logic track_qctx_cmd_valid,
    output logic track_qctx_cmd_ready,
    input qcmd_t track_qctx_cmd,
    output logic qctx_track_rsp_valid,
    input logic qctx_track_rsp_ready,
    output qcmd_rsp_t qctx_track_rsp,
    output logic qctx_init_valid,
    output q_init_t qctx_init,
    input logic regs_qctx_init_done,
    input logic arb_qctx_init_done,
    input logic fetch_qctx_init_done,
    input logic cpl_qctx_init_done,
    output logic qctx_track_sqabort_valid,
    output logic [QID_W-1:0] qctx_track_sqabort_sqid,
    input logic track_qctx_sqabort_done_valid,
    input logic [NUM_FUNC-1:0][31:0] regs_fn_cc,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    // Only CAP.MQES is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t fw_glb_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_Q = NUM_FUNC + NUM_POOL;
  localparam int unsigned QIDX_W = $clog2(NUM_Q);
  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned DONE_W = 4;

  // SQE fields
  localparam int unsigned SQE_OPC_LSB = 0;
  localparam int unsigned SQE_PRP1_LSB = 192;
  localparam int unsigned SQE_CDW10_LSB = 320;
  localparam int unsigned SQE_CDW11_LSB = 352;
  localparam int unsigned CC_IOSQES_LSB = 16;
  localparam int unsigned CC_IOCQES_LSB = 20;
  localparam logic [3:0] IOSQES_64B = 4'd6;
  localparam logic [3:0] IOCQES_16B = 4'd4;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [HQID_W-1:0] host_qid;
    logic [ADDR_W-1:0] base;
    logic [QPTR_W-1:0] size;
    logic [QID_W-1:0] cqid;
    prio_e prio;
  } sq_entry_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [HQID_W-1:0] host_qid;
    logic [ADDR_W-1:0] base;
    logic [QPTR_W-1:0] size;
    logic [VEC_W-1:0] vector;
    logic ien;
    logic [QID_W-1:0] refs;
  } cq_entry_t;

  typedef enum logic [2:0] {
    OP_CREATE_CQ = 3'd0,
    OP_CREATE_SQ = 3'd1,
    OP_DELETE_SQ = 3'd2,
    OP_DELETE_CQ = 3'd3,
    OP_ADMIN_CQ = 3'd4,
    OP_ADMIN_SQ = 3'd5,
    OP_CLEAR = 3'd6,
    OP_OTHER = 3'd7
  } op_e;

  typedef enum logic [3:0] {
    M_IDLE = 4'd0,
    M_DECODE = 4'd1,
    M_READ = 4'd2,
    M_CHECK = 4'd3,
    M_INIT = 4'd4,
    M_WAIT_DONE = 4'd5,
    M_SQABORT = 4'd6,
    M_SQABORT_WAIT = 4'd7,
    M_CQ_READ = 4'd8,
    M_CQ_UPDATE = 4'd9,
    M_RSP = 4'd10,
    M_CLR_NEXT = 4'd11,
    M_CLR_READ = 4'd12,
    M_CLR_CHECK = 4'd13,
    M_LIFE_DONE = 4'd14
  } main_e;

  main_e state_q;
  op_e op_q;

  // Request held by the engine
  qcmd_t cmd_q;
  logic [11:0] life_asqs_q;
  logic [ADDR_W-1:0] life_asq_q;
  logic [FIDX_W-1:0] func_q;
  logic [HQID_W-1:0] host_qid_q;
  logic [QIDX_W-1:0] qid_q;
  logic [QIDX_W-1:0] cqid_q;
  logic qid_in_range_q;
  logic cqid_in_range_q;
  logic stale_q;
  logic [STATUS_W-1:0] status_q;

  // Queue existence, in flops so reset clears it
  logic [NUM_Q-1:0] sq_valid_q;
  logic [NUM_Q-1:0] cq_valid_q;

  // Configuration arrays
  logic sq_rd_en;
  logic [QIDX_W-1:0] sq_rd_addr;
  logic [$bits(sq_entry_t)-1:0] sq_rd_data;
  logic sq_wr_en;
  logic [QIDX_W-1:0] sq_wr_addr;
  sq_entry_t sq_wr_entry;
  logic cq_rd_en;
  logic [QIDX_W-1:0] cq_rd_addr;
  logic [$bits(cq_entry_t)-1:0] cq_rd_data;
  logic cq_wr_en;
  logic [QIDX_W-1:0] cq_wr_addr;
  cq_entry_t cq_wr_entry;
  sq_entry_t sq_rd;
  cq_entry_t cq_rd;
  cq_entry_t cq_hold_q;

  // Init broadcast
  q_init_t init_q;
  logic [DONE_W-1:0] done_seen_q;
  logic [DONE_W-1:0] done_now;
  logic done_all;

  // Life clear walk
  logic clr_cq_pass_q;
  logic [HQID_W-1:0] clr_index_q;

  logic rsp_valid_q;
  logic [STATUS_W-1:0] rsp_status_q;
  logic life_done_q;
  logic life_ok_q;
  logic sqabort_valid_q;

  // Decoded command fields
  logic [7:0] cmd_opcode;
  logic [ADDR_W-1:0] cmd_prp1;
  logic [31:0] cmd_cdw10;
  // CDW11 bits 15:3 are reserved in both create commands
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] cmd_cdw11;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QPTR_W-1:0] cmd_qsize;
  logic cmd_pc;
  logic cmd_ien;
  logic [15:0] cmd_iv;
  prio_e cmd_prio;
  logic [3:0] cmd_iosqes;
  logic [3:0] cmd_iocqes;
  logic [9:0] cfg_pool_base;
  logic [10:0] cfg_pool_count;

  logic [QIDX_W:0] qid_global;
  logic [QIDX_W:0] cqid_global;
  logic [QIDX_W:0] clr_global;
  logic life_take;
  logic cmd_take;
  logic run_q;

  assign sq_rd = sq_entry_t'(sq_rd_data);
  assign cq_rd = cq_entry_t'(cq_rd_data);

  assign cmd_opcode = cmd_q.sqe[SQE_OPC_LSB+:8];
  assign cmd_prp1 = cmd_q.sqe[SQE_PRP1_LSB+:ADDR_W];
  assign cmd_cdw10 = cmd_q.sqe[SQE_CDW10_LSB+:32];
  assign cmd_cdw11 = cmd_q.sqe[SQE_CDW11_LSB+:32];
  assign cmd_qsize = cmd_cdw10[31:16];
  assign cmd_pc = cmd_cdw11[0];
  assign cmd_ien = cmd_cdw11[1];
  assign cmd_iv = cmd_cdw11[31:16];
  assign cmd_prio = prio_e'(cmd_cdw11[2:1]);
  assign cmd_iosqes = regs_fn_cc[func_q][CC_IOSQES_LSB+:4];
  assign cmd_iocqes = regs_fn_cc[func_q][CC_IOCQES_LSB+:4];
  assign cfg_pool_base = fw_fn_cfg[func_q].pool_base;
  assign cfg_pool_count = fw_fn_cfg[func_q].pool_count;

  // Requests are taken from the first cycle after reset
  assign life_take = run_q && (state_q == M_IDLE) && life_qctx_req_valid;
  assign cmd_take = run_q && (state_q == M_IDLE) && !life_qctx_req_valid && !life_qctx_req_pend &&
      track_qctx_cmd_valid;
  assign life_qctx_req_ready = life_take;
  assign track_qctx_cmd_ready = cmd_take;

  // Init acknowledgements
  assign done_now = {
    cpl_qctx_init_done, fetch_qctx_init_done, arb_qctx_init_done, regs_qctx_init_done
  };
  assign done_all = &(done_seen_q | done_now);

  // Host queue number to global number
  function automatic logic [QIDX_W:0] pool_global(input logic [9:0] base,
                                                  input logic [QIDX_W:0] host_qid);
    return (QIDX_W + 1)'(NUM_FUNC) + (QIDX_W + 1)'(base) + (QIDX_W + 1)'(host_qid) - 1'b1;
  endfunction

  assign qid_global  = pool_global(cfg_pool_base, (QIDX_W + 1)'(cmd_cdw10[15:0]));
  assign cqid_global = pool_global(cfg_pool_base, (QIDX_W + 1)'(cmd_cdw11[31:16]));
  assign clr_global  = pool_global(cfg_pool_base, (QIDX_W + 1)'(clr_index_q));

  // Checks, in the order the commands define
  always_comb begin
    logic qid_bad;
    logic cqid_bad;
    logic size_bad;
    status_q = ST_SUCCESS;
    qid_bad  = !qid_in_range_q;
    cqid_bad = !cqid_in_range_q || !cq_valid_q[cqid_q] || (cq_rd.func != FUNC_W'(func_q));
    size_bad = (cmd_qsize == '0) || (cmd_qsize > fw_glb_cfg.cap_mqes);
    case (op_q)
      OP_CREATE_CQ: begin
        if (qid_bad || cq_valid_q[qid_q]) status_q = ST_INVALID_QID;
        else if (size_bad) status_q = ST_INVALID_QSIZE;
        else if (!cmd_pc) status_q = ST_INVALID_FIELD;
        else if (cmd_ien && (cmd_iv >= 16'(NUM_VEC))) status_q = ST_INVALID_VECTOR;
        else if ((cmd_prp1[11:0] != '0) || (cmd_iocqes != IOCQES_16B)) status_q = ST_INVALID_FIELD;
      end
      OP_CREATE_SQ: begin
        if (qid_bad || sq_valid_q[qid_q]) status_q = ST_INVALID_QID;
        else if (size_bad) status_q = ST_INVALID_QSIZE;
        else if (!cmd_pc) status_q = ST_INVALID_FIELD;
        else if (cqid_bad) status_q = ST_CQ_INVALID;
        else if ((cmd_prp1[11:0] != '0) || (cmd_iosqes != IOSQES_64B)) status_q = ST_INVALID_FIELD;
      end
      OP_DELETE_SQ: begin
        if (qid_bad || !sq_valid_q[qid_q] || (sq_rd.func != FUNC_W'(func_q))) begin
          status_q = ST_INVALID_QID;
        end
      end
      OP_DELETE_CQ: begin
        if (qid_bad || !cq_valid_q[qid_q] || (cq_rd.func != FUNC_W'(func_q))) begin
          status_q = ST_INVALID_QID;
        end else if (cq_rd.refs != '0) begin
          status_q = ST_INVALID_QDELETION;
        end
      end
      default: status_q = ST_INVALID_OPCODE;
    endcase
  end

  // Array ports
  always_comb begin
    sq_rd_en   = 1'b0;
    sq_rd_addr = qid_q;
    cq_rd_en   = 1'b0;
    cq_rd_addr = qid_q;
    case (state_q)
      M_READ: begin
        sq_rd_en   = 1'b1;
        cq_rd_en   = 1'b1;
        cq_rd_addr = (op_q == OP_CREATE_SQ) ? cqid_q : qid_q;
      end
      M_CQ_READ: begin
        cq_rd_en   = 1'b1;
        cq_rd_addr = QIDX_W'(init_q.cqid);
      end
      M_CLR_READ: begin
        sq_rd_en = 1'b1;
        cq_rd_en = 1'b1;
      end
      default: ;
    endcase
  end

  // Commit after every owner acknowledged
  always_comb begin
    sq_wr_en = 1'b0;
    sq_wr_addr = qid_q;
    sq_wr_entry = '0;
    cq_wr_en = 1'b0;
    cq_wr_addr = qid_q;
    cq_wr_entry = cq_hold_q;
    if ((state_q == M_WAIT_DONE) && done_all) begin
      case (op_q)
        OP_CREATE_SQ, OP_ADMIN_SQ: begin
          sq_wr_en = 1'b1;
          sq_wr_entry.func = init_q.func;
          sq_wr_entry.host_qid = init_q.host_qid;
          sq_wr_entry.base = init_q.base;
          sq_wr_entry.size = init_q.size;
          sq_wr_entry.cqid = init_q.cqid;
          sq_wr_entry.prio = init_q.prio;
          cq_wr_en = 1'b1;
          cq_wr_addr = QIDX_W'(init_q.cqid);
          cq_wr_entry.refs = cq_hold_q.refs + 1'b1;
        end
        OP_CREATE_CQ, OP_ADMIN_CQ: begin
          cq_wr_en = 1'b1;
          cq_wr_entry.func = init_q.func;
          cq_wr_entry.host_qid = init_q.host_qid;
          cq_wr_entry.base = init_q.base;
          cq_wr_entry.size = init_q.size;
          cq_wr_entry.vector = init_q.vector;
          cq_wr_entry.ien = init_q.ien;
          cq_wr_entry.refs = '0;
        end
        default: ;
      endcase
    end else if (state_q == M_CQ_UPDATE) begin
      cq_wr_en = 1'b1;
      cq_wr_addr = QIDX_W'(init_q.cqid);
      cq_wr_entry = cq_rd;
      cq_wr_entry.refs = cq_rd.refs - 1'b1;
    end
  end

  bnv_ram_1r1w #(
      .DEPTH(NUM_Q),
      .WIDTH($bits(sq_entry_t))
  ) u_sq_ram (
      .clk(clk),
      .rd_en(sq_rd_en),
      .rd_addr(sq_rd_addr),
      .rd_data(sq_rd_data),
      .wr_en(sq_wr_en),
      .wr_addr(sq_wr_addr),
      .wr_data(sq_wr_entry)
  );

  bnv_ram_1r1w #(
      .DEPTH(NUM_Q),
      .WIDTH($bits(cq_entry_t))
  ) u_cq_ram (
      .clk(clk),
      .rd_en(cq_rd_en),
      .rd_addr(cq_rd_addr),
      .rd_data(cq_rd_data),
      .wr_en(cq_wr_en),
      .wr_addr(cq_wr_addr),
      .wr_data(cq_wr_entry)
  );

  // Engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      state_q <= M_IDLE;
      op_q <= OP_OTHER;
      cmd_q <= '0;
      life_asqs_q <= '0;
      life_asq_q <= '0;
      func_q <= '0;
      host_qid_q <= '0;
      qid_q <= '0;
      cqid_q <= '0;
      qid_in_range_q <= 1'b0;
      cqid_in_range_q <= 1'b0;
      stale_q <= 1'b0;
      cq_hold_q <= '0;
      init_q <= '0;
      done_seen_q <= '0;
      clr_cq_pass_q <= 1'b0;
      clr_index_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_status_q <= ST_SUCCESS;
      life_done_q <= 1'b0;
      life_ok_q <= 1'b0;
      sqabort_valid_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      life_done_q <= 1'b0;
      sqabort_valid_q <= 1'b0;
      done_seen_q <= done_seen_q | done_now;

      case (state_q)
        M_IDLE: begin
          if (life_take) begin
            life_asqs_q <= life_qctx_req.asqs;
            life_asq_q <= life_qctx_req.asq;
            func_q <= FIDX_W'(life_qctx_req.func);
            if (life_qctx_req.clear) begin
              op_q <= OP_CLEAR;
              clr_cq_pass_q <= 1'b0;
              clr_index_q <= '0;
              state_q <= M_CLR_NEXT;
            end else begin
              // Admin CQ first, so the admin SQ binds to an existing CQ
              op_q <= OP_ADMIN_CQ;
              qid_q <= QIDX_W'(life_qctx_req.func);
              init_q <= '0;
              init_q.is_cq <= 1'b1;
              init_q.qid <= QID_W'(life_qctx_req.func);
              init_q.func <= life_qctx_req.func;
              init_q.size <= QPTR_W'(life_qctx_req.acqs);
              init_q.base <= life_qctx_req.acq;
              init_q.ien <= 1'b1;
              life_ok_q <= (life_qctx_req.asqs != '0) && (life_qctx_req.acqs != '0);
              if ((life_qctx_req.asqs != '0) && (life_qctx_req.acqs != '0)) begin
                state_q <= M_INIT;
              end else begin
                state_q <= M_LIFE_DONE;
              end
            end
          end else if (cmd_take) begin
            cmd_q   <= track_qctx_cmd;
            func_q  <= FIDX_W'(track_qctx_cmd.func);
            state_q <= M_DECODE;
          end
        end

        M_DECODE: begin
          host_qid_q <= cmd_cdw10[15:0];
          qid_q <= QIDX_W'(qid_global);
          cqid_q <= QIDX_W'(cqid_global);
          qid_in_range_q <= (cmd_cdw10[15:0] != '0) &&
              (cmd_cdw10[15:0] <= HQID_W'(cfg_pool_count)) &&
              (32'(qid_global) < NUM_Q);
          cqid_in_range_q <= (cmd_cdw11[31:16] != '0) &&
              (cmd_cdw11[31:16] <= HQID_W'(cfg_pool_count)) &&
              (32'(cqid_global) < NUM_Q);
          stale_q <= (cmd_q.gen != life_fn_gen[func_q]) || (32'(cmd_q.func) >= NUM_FUNC);
          case (cmd_opcode)
            OPC_CREATE_CQ: op_q <= OP_CREATE_CQ;
            OPC_CREATE_SQ: op_q <= OP_CREATE_SQ;
            OPC_DELETE_SQ: op_q <= OP_DELETE_SQ;
            OPC_DELETE_CQ: op_q <= OP_DELETE_CQ;
            default: op_q <= OP_OTHER;
          endcase
          state_q <= M_READ;
        end

        M_READ: begin
          state_q <= M_CHECK;
        end

        M_CHECK: begin
          cq_hold_q <= cq_rd;
          init_q <= '0;
          init_q.qid <= QID_W'(qid_q);
          init_q.host_qid <= host_qid_q;
          init_q.func <= FUNC_W'(func_q);
          init_q.size <= cmd_qsize;
          init_q.base <= cmd_prp1;
          if (stale_q) begin
            // The function was reset after this command was fetched
            rsp_valid_q <= 1'b1;
            rsp_status_q <= ST_ABORT_REQUESTED;
            state_q <= M_RSP;
          end else if (status_q != ST_SUCCESS) begin
            rsp_valid_q <= 1'b1;
            rsp_status_q <= status_q;
            state_q <= M_RSP;
          end else begin
            state_q <= M_INIT;
            case (op_q)
              OP_CREATE_CQ: begin
                init_q.is_cq <= 1'b1;
                init_q.vector <= VEC_W'(cmd_iv);
                init_q.ien <= cmd_ien;
              end
              OP_CREATE_SQ: begin
                init_q.cqid <= QID_W'(cqid_q);
                init_q.prio <= cmd_prio;
                cq_hold_q   <= cq_rd;
              end
              OP_DELETE_SQ: begin
                init_q.del  <= 1'b1;
                init_q.size <= sq_rd.size;
                init_q.base <= sq_rd.base;
                init_q.cqid <= sq_rd.cqid;
                init_q.prio <= sq_rd.prio;
              end
              default: begin
                init_q.del <= 1'b1;
                init_q.is_cq <= 1'b1;
                init_q.size <= cq_rd.size;
                init_q.base <= cq_rd.base;
                init_q.vector <= cq_rd.vector;
                init_q.ien <= cq_rd.ien;
              end
            endcase
          end
        end

        M_INIT: begin
          done_seen_q <= '0;
          state_q <= M_WAIT_DONE;
        end

        M_WAIT_DONE: begin
          if (done_all) begin
            done_seen_q <= '0;
            case (op_q)
              OP_CREATE_CQ: begin
                rsp_valid_q <= 1'b1;
                rsp_status_q <= ST_SUCCESS;
                state_q <= M_RSP;
              end
              OP_CREATE_SQ: begin
                rsp_valid_q <= 1'b1;
                rsp_status_q <= ST_SUCCESS;
                state_q <= M_RSP;
              end
              OP_DELETE_SQ: begin
                state_q <= M_SQABORT;
              end
              OP_DELETE_CQ: begin
                rsp_valid_q <= 1'b1;
                rsp_status_q <= ST_SUCCESS;
                state_q <= M_RSP;
              end
              OP_ADMIN_CQ: begin
                op_q <= OP_ADMIN_SQ;
                // The admin SQ commit adds its reference to the CQ entry written now
                cq_hold_q <= cq_wr_entry;
                init_q.is_cq <= 1'b0;
                init_q.size <= QPTR_W'(life_asqs_q);
                init_q.base <= life_asq_q;
                init_q.cqid <= QID_W'(func_q);
                init_q.prio <= PRIO_URGENT;
                init_q.ien <= 1'b0;
                state_q <= M_INIT;
              end
              OP_ADMIN_SQ: begin
                state_q <= M_LIFE_DONE;
              end
              default: begin
                state_q <= M_CLR_NEXT;
                clr_index_q <= clr_index_q + 1'b1;
              end
            endcase
          end
        end

        M_SQABORT: begin
          sqabort_valid_q <= 1'b1;
          state_q <= M_SQABORT_WAIT;
        end

        M_SQABORT_WAIT: begin
          if (track_qctx_sqabort_done_valid) state_q <= M_CQ_READ;
        end

        M_CQ_READ: begin
          state_q <= M_CQ_UPDATE;
        end

        M_CQ_UPDATE: begin
          rsp_valid_q <= 1'b1;
          rsp_status_q <= ST_SUCCESS;
          state_q <= M_RSP;
        end

        M_RSP: begin
          if (qctx_track_rsp_ready) begin
            rsp_valid_q <= 1'b0;
            state_q <= M_IDLE;
          end
        end

        M_CLR_NEXT: begin
          if (clr_index_q == '0) begin
            qid_q <= QIDX_W'(func_q);
          end else begin
            qid_q <= QIDX_W'(clr_global);
          end
          if ((clr_index_q > HQID_W'(cfg_pool_count)) ||
              ((clr_index_q != '0) && (32'(clr_global) >= NUM_Q))) begin
            if (clr_cq_pass_q) begin
              state_q <= M_LIFE_DONE;
            end else begin
              clr_cq_pass_q <= 1'b1;
              clr_index_q   <= '0;
            end
          end else begin
            state_q <= M_CLR_READ;
          end
        end

        M_CLR_READ: begin
          if (clr_cq_pass_q ? cq_valid_q[qid_q] : sq_valid_q[qid_q]) begin
            state_q <= M_CLR_CHECK;
          end else begin
            clr_index_q <= clr_index_q + 1'b1;
            state_q <= M_CLR_NEXT;
          end
        end

        M_CLR_CHECK: begin
          init_q <= '0;
          init_q.del <= 1'b1;
          init_q.is_cq <= clr_cq_pass_q;
          init_q.qid <= QID_W'(qid_q);
          init_q.func <= FUNC_W'(func_q);
          if (clr_cq_pass_q) begin
            init_q.host_qid <= cq_rd.host_qid;
            init_q.size <= cq_rd.size;
            init_q.base <= cq_rd.base;
            init_q.vector <= cq_rd.vector;
            init_q.ien <= cq_rd.ien;
          end else begin
            init_q.host_qid <= sq_rd.host_qid;
            init_q.size <= sq_rd.size;
            init_q.base <= sq_rd.base;
            init_q.cqid <= sq_rd.cqid;
            init_q.prio <= sq_rd.prio;
          end
          // A queue of another function in an overlapping pool range is left alone
          if ((clr_cq_pass_q ? cq_rd.func : sq_rd.func) == FUNC_W'(func_q)) begin
            state_q <= M_INIT;
          end else begin
            clr_index_q <= clr_index_q + 1'b1;
            state_q <= M_CLR_NEXT;
          end
        end

        M_LIFE_DONE: begin
          life_done_q <= 1'b1;
          state_q <= M_IDLE;
        end

        default: state_q <= M_IDLE;
      endcase
    end
  end

  // Existence flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_q <= '0;
      cq_valid_q <= '0;
    end else if ((state_q == M_WAIT_DONE) && done_all) begin
      case (op_q)
        OP_CREATE_SQ, OP_ADMIN_SQ: sq_valid_q[qid_q] <= 1'b1;
        OP_CREATE_CQ, OP_ADMIN_CQ: cq_valid_q[qid_q] <= 1'b1;
        OP_DELETE_SQ: sq_valid_q[qid_q] <= 1'b0;
        OP_DELETE_CQ: cq_valid_q[qid_q] <= 1'b0;
        default: begin
          if (clr_cq_pass_q) cq_valid_q[qid_q] <= 1'b0;
          else sq_valid_q[qid_q] <= 1'b0;
        end
      endcase
    end
  end

  assign qctx_init_valid = (state_q == M_INIT);
  assign qctx_init = init_q;
  assign qctx_track_rsp_valid = rsp_valid_q;
  assign qctx_track_rsp.tag = cmd_q.tag;
  assign qctx_track_rsp.status = rsp_status_q;
  assign qctx_track_rsp.dw0 = '0;
  assign qctx_life_done_valid = life_done_q;
  assign qctx_life_done_ok = life_ok_q || (op_q == OP_CLEAR);
  assign qctx_track_sqabort_valid = sqabort_valid_q;
  assign qctx_track_sqabort_sqid = QID_W'(qid_q);

endmodule
