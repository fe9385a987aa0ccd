// Barbet-NVMe shared widths, messages and codes
package bnv_pkg;

  // Sizes
  localparam int unsigned FULL_NUM_FUNC = 64;
  localparam int unsigned FUNC_W = 6;
  localparam int unsigned FULL_NUM_POOL = 1024;
  localparam int unsigned QID_W = 11;
  localparam int unsigned HQID_W = 16;
  localparam int unsigned QPTR_W = 16;
  localparam int unsigned FULL_NUM_TAG = 4096;
  localparam int unsigned TAG_W = 12;
  localparam int unsigned TAG_RSV_PER_FUNC = 32;
  localparam int unsigned TAG_ADMIN_PER_FUNC = 8;
  localparam int unsigned ADMIT_W = 13;
  localparam int unsigned ADMIT_RESET = 512;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned NUM_VEC = 32;
  localparam int unsigned VEC_W = 5;
  localparam int unsigned MAX_GRANT = 8;
  localparam int unsigned GRANT_W = 4;
  // SQEs an SQ may have in fetch before it leaves its ready list. Counting SQEs rather than reads
  // keeps an SQ's rate independent of its grant size, so a low weight does not also cap the SQ.
  localparam int unsigned SQ_FETCH_LIMIT = 32;
  localparam int unsigned CPL_ROOM_W = 3;
  // Cycles from a run state change to the last grant pop made on the old state. The arbiter
  // registers its pick candidates and then the pick, so a grant can still leave this long after
  // the function stops running, and the lifecycle unit waits it out before it trusts the busy flags.
  localparam int unsigned ARB_STOP_CYCLES = 2;

  // PCIe read tags, split by owner
  localparam int unsigned RD_TAG_W = 8;
  localparam int unsigned FETCH_TAG_BASE = 0;
  localparam int unsigned FETCH_TAG_NUM = 64;
  localparam int unsigned PRP_TAG_BASE = 64;
  localparam int unsigned DATA_TAG_BASE = 96;
  localparam int unsigned DATA_TAG_NUM = 160;

  // Datapath
  localparam int unsigned TLP_W = 512;
  localparam int unsigned TLP_DW = 16;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned PAGE_W = 52;
  localparam int unsigned SQE_W = 512;
  localparam int unsigned BAR_ADDR_W = 15;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_ID_W = 5;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned NUM_XCTX = 16;
  localparam int unsigned XCTX_W = 4;

  // Translation
  localparam int unsigned ATC_SETS = 128;
  localparam int unsigned ATC_WAYS = 8;
  localparam int unsigned NUM_MSHR = 32;
  localparam int unsigned MSHR_W = 5;
  localparam int unsigned NUM_INV = 32;
  localparam int unsigned INV_W = 5;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned ATC_REQ_ID_W = 8;

  // Back end
  localparam int unsigned ABORT_SEQ_W = 8;
  localparam int unsigned XFER_LEN_W = 24;

  // APB
  localparam int unsigned APB_ADDR_W = 16;

  // BAR0 layout (byte offsets)
  localparam logic [BAR_ADDR_W-1:0] BAR_CAP = 15'h0000;
  localparam logic [BAR_ADDR_W-1:0] BAR_VS = 15'h0008;
  localparam logic [BAR_ADDR_W-1:0] BAR_CC = 15'h0014;
  localparam logic [BAR_ADDR_W-1:0] BAR_CSTS = 15'h001c;
  localparam logic [BAR_ADDR_W-1:0] BAR_AQA = 15'h0024;
  localparam logic [BAR_ADDR_W-1:0] BAR_ASQ = 15'h0028;
  localparam logic [BAR_ADDR_W-1:0] BAR_ACQ = 15'h0030;
  localparam logic [BAR_ADDR_W-1:0] BAR_DB_BASE = 15'h1000;
  localparam logic [BAR_ADDR_W-1:0] BAR_DB_END = 15'h3fff;
  localparam logic [BAR_ADDR_W-1:0] BAR_MSIX_TABLE = 15'h4000;
  localparam logic [BAR_ADDR_W-1:0] BAR_MSIX_PBA = 15'h5000;
  localparam logic [31:0] NVME_VS = 32'h0002_0400;

  // TLP format and type (header DW0 bits 31:24)
  localparam logic [7:0] TLP_MRD32 = 8'h00;
  localparam logic [7:0] TLP_MRD64 = 8'h20;
  localparam logic [7:0] TLP_MWR32 = 8'h40;
  localparam logic [7:0] TLP_MWR64 = 8'h60;
  localparam logic [7:0] TLP_CPL = 8'h0a;
  localparam logic [7:0] TLP_CPLD = 8'h4a;

  // Completion status
  localparam logic [2:0] CPL_SC = 3'b000;
  localparam logic [2:0] CPL_UR = 3'b001;

  // NVMe status field as {DNR, M, CRD[1:0], SCT[2:0], SC[7:0]}
  localparam int unsigned STATUS_W = 15;
  localparam logic [STATUS_W-1:0] ST_SUCCESS = 15'h0000;
  localparam logic [STATUS_W-1:0] ST_INVALID_OPCODE = 15'h0001;
  localparam logic [STATUS_W-1:0] ST_INVALID_FIELD = 15'h4002;
  localparam logic [STATUS_W-1:0] ST_DATA_XFER_ERROR = 15'h0004;
  localparam logic [STATUS_W-1:0] ST_ABORT_REQUESTED = 15'h0007;
  localparam logic [STATUS_W-1:0] ST_ABORT_SQ_DELETION = 15'h0008;
  localparam logic [STATUS_W-1:0] ST_INVALID_PRP_OFFSET = 15'h4013;
  localparam logic [STATUS_W-1:0] ST_CQ_INVALID = 15'h4100;
  localparam logic [STATUS_W-1:0] ST_INVALID_QID = 15'h4101;
  localparam logic [STATUS_W-1:0] ST_INVALID_QSIZE = 15'h4102;
  localparam logic [STATUS_W-1:0] ST_INVALID_VECTOR = 15'h4108;
  localparam logic [STATUS_W-1:0] ST_INVALID_QDELETION = 15'h410c;

  // Admin opcodes handled in hardware
  localparam logic [7:0] OPC_DELETE_SQ = 8'h00;
  localparam logic [7:0] OPC_CREATE_SQ = 8'h01;
  localparam logic [7:0] OPC_DELETE_CQ = 8'h04;
  localparam logic [7:0] OPC_CREATE_CQ = 8'h05;
  localparam logic [7:0] OPC_ASYNC_EVENT = 8'h0c;

  // Function run state, owned by the lifecycle unit
  typedef enum logic [2:0] {
    FN_OFF = 3'd0,
    FN_RUN = 3'd1,
    FN_DRAIN = 3'd2,
    FN_RESET = 3'd3,
    FN_FATAL = 3'd4
  } fn_state_e;

  // SQ priority class, NVMe encoding of QPRIO
  typedef enum logic [1:0] {
    PRIO_URGENT = 2'd0,
    PRIO_HIGH = 2'd1,
    PRIO_MEDIUM = 2'd2,
    PRIO_LOW = 2'd3
  } prio_e;

  // Host MMIO access after TLP decode, one qword
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic write;
    logic [BAR_ADDR_W-1:0] addr;
    logic [7:0] byte_en;
    logic [63:0] data;
    logic [15:0] req_id;
    logic [7:0] tag;
    logic [2:0] tc;
    logic [1:0] attr;
    logic bad;
    logic bme;
  } mmio_req_t;

  // Completion beat delivered to the owner of a read tag
  typedef struct packed {
    logic [RD_TAG_W-1:0] tag;
    logic [15:0] req_id;
    logic [2:0] status;
    logic [11:0] byte_count;
    logic [6:0] lower_addr;
    logic [9:0] len_dw;
    logic has_data;
    logic first;
    logic last;
    logic [TLP_W-1:0] data;
  } rx_cpl_t;

  // TX client request
  typedef enum logic [1:0] {
    TX_MRD = 2'd0,
    TX_MWR = 2'd1,
    TX_CPLD = 2'd2,
    TX_CPL = 2'd3
  } tx_kind_e;

  typedef struct packed {
    tx_kind_e kind;
    logic [FUNC_W-1:0] func;
    logic [ADDR_W-1:0] addr;
    logic at;
    logic [9:0] len_dw;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [7:0] tag;
    logic [15:0] req_id;
    logic [11:0] byte_count;
    logic [6:0] lower_addr;
    logic [2:0] cpl_status;
    logic epoch_release;
    logic [EPOCH_W-1:0] epoch;
  } tx_hdr_t;

  // Doorbell event from the register target
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic is_cq;
    logic [QID_W-1:0] qid;
    logic [QPTR_W-1:0] value;
  } db_event_t;

  // Invalid doorbell report
  typedef enum logic [1:0] {
    BADDB_NO_QUEUE = 2'd0,
    BADDB_RANGE = 2'd1,
    BADDB_PASSES_HEAD = 2'd2
  } baddb_reason_e;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    baddb_reason_e reason;
    logic is_cq;
    logic [HQID_W-1:0] host_qid;
    logic [QPTR_W-1:0] value;
  } baddb_t;

  // Queue initialise event, broadcast by the queue context store
  typedef struct packed {
    logic del;
    logic is_cq;
    logic [QID_W-1:0] qid;
    logic [HQID_W-1:0] host_qid;
    logic [FUNC_W-1:0] func;
    logic [QPTR_W-1:0] size;
    logic [ADDR_W-1:0] base;
    logic [QID_W-1:0] cqid;
    prio_e prio;
    logic [VEC_W-1:0] vector;
    logic ien;
  } q_init_t;

  // Grant from the arbiter to the fetch engine
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0] gen;
    logic [QID_W-1:0] sqid;
    logic [HQID_W-1:0] host_sqid;
    logic [QID_W-1:0] cqid;
    logic [QPTR_W-1:0] head;
    logic [QPTR_W-1:0] size;
    logic [GRANT_W-1:0] count;
    logic express;
  } grant_t;

  // Fetch done, one per grant, in issue order per SQ
  typedef struct packed {
    logic [QID_W-1:0] sqid;
    logic [GRANT_W-1:0] count;
  } fetch_done_t;

  // Credit release to the arbiter
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic admin;
    logic [GRANT_W-1:0] count;
  } credit_rel_t;

  // CQ slot service between tracker and arbiter
  typedef struct packed {
    logic reserve;
    logic [QID_W-1:0] cqid;
    logic [TAG_W-1:0] tag;
  } slot_req_t;

  // One SQE handed from fetch to the tracker
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0] gen;
    logic [QID_W-1:0] sqid;
    logic [HQID_W-1:0] host_sqid;
    logic [QID_W-1:0] cqid;
    logic express;
    logic [SQE_W-1:0] sqe;
  } sqe_msg_t;

  // Admin queue command routed to the queue context store
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0] gen;
    logic [SQE_W-1:0] sqe;
  } qcmd_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [STATUS_W-1:0] status;
    logic [31:0] dw0;
  } qcmd_rsp_t;

  // Completion request to the completion engine
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0] gen;
    logic [QID_W-1:0] cqid;
    logic [QID_W-1:0] sqid;
    logic [HQID_W-1:0] host_sqid;
    logic [15:0] cid;
    logic [STATUS_W-1:0] status;
    logic [31:0] dw0;
    logic [31:0] dw1;
  } cqe_req_t;

  // Back-end command stream (block to back end)
  typedef enum logic [1:0] {
    BE_COMMAND = 2'd0,
    BE_XFER_DONE = 2'd1,
    BE_ABORT = 2'd2
  } be_cmd_kind_e;

  typedef struct packed {
    be_cmd_kind_e kind;
    logic [TAG_W-1:0] tag;
    logic [FUNC_W-1:0] func;
    logic [HQID_W-1:0] sqid;
    logic [SQE_W-1:0] sqe;
    logic [STATUS_W-1:0] status;
    logic abort_sq;
    logic [ABORT_SEQ_W-1:0] seq;
  } be_cmd_t;

  // Back-end response stream (back end to block)
  typedef enum logic [1:0] {
    BE_XFER = 2'd0,
    BE_COMPLETE = 2'd1,
    BE_ABORT_ACK = 2'd2
  } be_rsp_kind_e;

  typedef struct packed {
    be_rsp_kind_e kind;
    logic [TAG_W-1:0] tag;
    logic to_ctrl;
    logic [31:0] offset;
    logic [XFER_LEN_W-1:0] length;
    logic [31:0] total;
    logic [AXI_ADDR_W-1:0] buf_addr;
    logic [STATUS_W-1:0] status;
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [ABORT_SEQ_W-1:0] seq;
  } be_rsp_t;

  // Transfer handed from the tracker to the DMA engine
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0] gen;
    logic to_ctrl;
    logic [31:0] offset;
    logic [XFER_LEN_W-1:0] length;
    logic [31:0] total;
    logic [AXI_ADDR_W-1:0] buf_addr;
    logic [ADDR_W-1:0] prp1;
    logic [ADDR_W-1:0] prp2;
  } xfer_req_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [STATUS_W-1:0] status;
  } xfer_done_t;

  // PRP walk between DMA and PRP engine
  typedef struct packed {
    logic [XCTX_W-1:0] ctx;
    logic [TAG_W-1:0] tag;
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0] gen;
    logic [31:0] offset;
    logic [XFER_LEN_W-1:0] length;
    logic [31:0] total;
    logic [ADDR_W-1:0] prp1;
    logic [ADDR_W-1:0] prp2;
  } prp_req_t;

  typedef struct packed {
    logic [XCTX_W-1:0] ctx;
    logic [ADDR_W-1:0] addr;
    logic [12:0] len;
    logic last;
    logic err;
    logic [STATUS_W-1:0] status;
  } prp_seg_t;

  // Transfer context state of the DMA engine, as kept while its translation is outstanding
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [12:0] len;
    logic err;
    logic [STATUS_W-1:0] status;
  } dma_seg_t;

  typedef struct packed {
    xfer_req_t xfer;
    logic [XFER_LEN_W-1:0] req_pos;
    logic prp_done;
    dma_seg_t [1:0] segq;
    logic [1:0] segq_count;
    logic segq_rd;
    logic [ADDR_W-1:0] seg_addr;
    logic [12:0] seg_rem;
    logic [XFER_LEN_W-1:0] seg_pos;
  } dma_park_t;

  // Translation requests from the three clients
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0] gen;
    logic [PAGE_W-1:0] page;
    logic write;
    logic [ATC_REQ_ID_W-1:0] id;
  } atc_req_t;

  typedef struct packed {
    logic [ATC_REQ_ID_W-1:0] id;
    logic [PAGE_W-1:0] page;
    logic at;
    logic ok;
    logic [EPOCH_W-1:0] epoch;
  } atc_rsp_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [EPOCH_W-1:0] epoch;
  } epoch_rel_t;

  // ATS port
  typedef enum logic [1:0] {
    ATS_OK = 2'd0,
    ATS_FAIL = 2'd1,
    ATS_DENIED = 2'd2
  } ats_status_e;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [PAGE_W-1:0] page;
    logic write;
    logic [MSHR_W-1:0] id;
  } ats_req_t;

  typedef struct packed {
    logic inval;
    logic [MSHR_W-1:0] id;
    logic [FUNC_W-1:0] func;
    ats_status_e status;
    logic read_ok;
    logic write_ok;
    logic [PAGE_W-1:0] page;
    logic [5:0] range_log2;
  } ats_in_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [INV_W-1:0] id;
  } ats_cpl_t;

  // Controller configuration event from the register target
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [31:0] cc_old;
    logic [31:0] cc_new;
    logic [31:0] aqa;
    logic [ADDR_W-1:0] asq;
    logic [ADDR_W-1:0] acq;
    logic bme;
  } cc_event_t;

  // Controller status per function
  typedef struct packed {
    logic shst_busy;
    logic shst_done;
    logic cfs;
    logic rdy;
  } csts_t;

  // Lifecycle requests to the queue context store
  typedef struct packed {
    logic clear;
    logic [FUNC_W-1:0] func;
    logic [11:0] asqs;
    logic [11:0] acqs;
    logic [ADDR_W-1:0] asq;
    logic [ADDR_W-1:0] acq;
  } life_q_req_t;

  // Firmware events
  typedef enum logic [3:0] {
    EV_NONE = 4'd0,
    EV_BAD_DOORBELL = 4'd1,
    EV_TIMEOUT = 4'd2,
    EV_SHUTDOWN = 4'd3,
    EV_FATAL = 4'd4,
    EV_RESET_DONE = 4'd5,
    EV_OVERFLOW = 4'd15
  } fw_event_code_e;

  typedef struct packed {
    fw_event_code_e code;
    logic [FUNC_W-1:0] func;
    logic [31:0] info;
  } fw_event_t;

  // Firmware configuration per function
  typedef struct packed {
    logic [9:0] pool_base;
    logic [10:0] pool_count;
    logic [3:0] weight;
    logic [11:0] shared_cap;
    logic [15:0] iops_rate;
    logic [15:0] iops_burst;
    logic [15:0] bw_rate;
    logic [15:0] bw_burst;
    logic [7:0] wrr_high;
    logic [7:0] wrr_medium;
    logic [7:0] wrr_low;
    logic [2:0] arb_burst;
    logic [6:0] cache_set_base;
    logic [2:0] cache_set_log2;
    logic [XCTX_W:0] xctx_limit;
    logic [15:0] cmd_timeout;
    logic [7:0] coal_count;
    logic [15:0] coal_time;
    logic [NUM_VEC-1:0] coal_disable;
  } fn_cfg_t;

  // Firmware configuration, global
  typedef struct packed {
    logic [7:0] quantum_scale;
    logic [3:0] cap_mpsmax;
    logic [7:0] cap_to;
    logic [15:0] cap_mqes;
    logic [23:0] read_timeout;
    logic [23:0] quarantine_timeout;
    logic [9:0] timeout_unit;
  } glb_cfg_t;

endpackage
