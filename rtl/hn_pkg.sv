// ============================================================================
// hn_pkg.sv : shared widths, structs and enums
// ============================================================================

package hn_pkg;

  // Status codes and response values are shared with the testbench and the
  // firmware header, so not every one is used by the RTL.
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Build limits
  // ==========================================================================
  // Field widths are sized for the large build. A build sets its array depths
  // through the top-level parameters, which must fit these widths.

  localparam int unsigned NUM_FUNC_MAX = 64;
  localparam int unsigned FUNC_W = 6;
  localparam int unsigned SLOT_W = 10;  // VQ and VI slots, up to 514
  localparam int unsigned QID_W = 10;  // queue identifier and vector index
  localparam int unsigned TAG_W = 10;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned QPTR_W = 12;  // queue index, MQES = 4095
  localparam int unsigned PF_PRIV_VQ = 2;
  localparam int unsigned PF_PRIV_VI = 2;
  localparam int unsigned VF_MAX_VQ = 64;
  localparam int unsigned VF_MAX_VI = 64;
  localparam int unsigned MQES = 4095;

  localparam int unsigned NUM_CTX_BANKS = 4;
  localparam int unsigned MAX_BURST_SQE = 8;
  localparam int unsigned FETCH_SLOTS = 16;
  localparam int unsigned READ_SLOTS = 32;
  localparam int unsigned FETCH_LIMIT_W = 5;  // FW_SLOT_LIMIT FETCH_FUNC and FETCH_SQ
  localparam int unsigned READ_LIMIT_W = 6;  // FW_SLOT_LIMIT READ_FUNC
  localparam int unsigned WRITE_SLOTS = 32;

  // Fetch slots and dispatch queue places per destination
  localparam int unsigned ADMIN_FETCH_SLOTS = 8;
  localparam int unsigned IO_FETCH_SLOTS = 15;
  localparam int unsigned DEST_ROOM_AHEAD = 2;  // grants the arbiter decides before it sees them
  localparam int unsigned ADMIN_DISP_DEPTH = 2;
  localparam int unsigned IO_DISP_DEPTH = 4;
  localparam int unsigned DISP_CREDIT_W = 3;

  // ==========================================================================
  // Datapath and AXI
  // ==========================================================================

  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned HADDR_W = 64;

  localparam int unsigned S_ID_W = 8;
  localparam int unsigned S_ADDR_W = 16;  // offset within a BAR
  localparam int unsigned S_USER_W = FUNC_W + 1;  // {bar_sel, func}
  localparam int unsigned M_ID_W = 7;
  localparam int unsigned M_USER_W = FUNC_W;

  // Master ID partition, top two bits
  localparam logic [1:0] MID_DATA = 2'b00;  // data mover read and write slots
  localparam logic [1:0] MID_FETCH = 2'b01;  // SQE fetch slots (reads)
  localparam logic [1:0] MID_CPL = 2'b01;  // CQE writes (writes)
  localparam logic [1:0] MID_PRP = 2'b10;  // PRP list reads

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [7:0] AXI_MAX_LEN = 8'd15;  // 512-byte bursts of 32-byte beats

  // ==========================================================================
  // Back end and firmware data
  // ==========================================================================

  localparam int unsigned HANDLE_W = 16;
  localparam int unsigned BEAT_W = 4;  // 16 beats of 32 bytes per buffer
  localparam int unsigned LEN_DW_W = 8;  // chunk length in dwords, 1 to 128
  localparam int unsigned XOFF_W = 21;  // byte offset within a command's data
  localparam int unsigned XTOT_W = 22;  // total transfer, up to 2 MiB
  localparam int unsigned SQE_W = 512;
  localparam int unsigned CQE_W = 128;

  // ==========================================================================
  // APB
  // ==========================================================================

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // ==========================================================================
  // Scalar types
  // ==========================================================================

  typedef logic [FUNC_W-1:0] func_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [QID_W-1:0] qid_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [QPTR_W-1:0] qptr_t;
  typedef logic [15:0] cid_t;
  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [HADDR_W-1:0] haddr_t;
  typedef logic [51:0] hpage_t;  // 4 KiB page number
  typedef logic [SQE_W-1:0] sqe_t;

  // ==========================================================================
  // NVMe status
  // ==========================================================================

  typedef struct packed {
    logic       dnr;
    logic       more;
    logic [1:0] crd;
    logic [2:0] sct;
    logic [7:0] sc;
  } status_t;

  localparam logic [2:0] SCT_GENERIC = 3'h0;
  localparam logic [2:0] SCT_CMD_SPECIFIC = 3'h1;

  localparam logic [7:0] SC_SUCCESS = 8'h00;
  localparam logic [7:0] SC_INVALID_OPCODE = 8'h01;
  localparam logic [7:0] SC_INVALID_FIELD = 8'h02;
  localparam logic [7:0] SC_DATA_XFER_ERROR = 8'h04;
  localparam logic [7:0] SC_ABORT_REQUESTED = 8'h07;
  localparam logic [7:0] SC_ABORT_SQ_DELETED = 8'h08;
  localparam logic [7:0] SC_INVALID_SGL_SEG = 8'h0D;
  localparam logic [7:0] SC_INVALID_SGL_NUM = 8'h0E;
  localparam logic [7:0] SC_DATA_SGL_LEN = 8'h0F;
  localparam logic [7:0] SC_SGL_TYPE_INVALID = 8'h11;
  localparam logic [7:0] SC_PRP_OFFSET_INVALID = 8'h13;
  localparam logic [7:0] SC_SGL_GRAN_INVALID = 8'h1E;

  // Command specific, queue management and virtualization
  localparam logic [7:0] SC_CQ_INVALID = 8'h00;
  localparam logic [7:0] SC_INVALID_QID = 8'h01;
  localparam logic [7:0] SC_INVALID_QSIZE = 8'h02;
  localparam logic [7:0] SC_INVALID_IV = 8'h08;
  localparam logic [7:0] SC_INVALID_QDELETE = 8'h0C;
  localparam logic [7:0] SC_INVALID_CTRL_ID = 8'h1F;
  localparam logic [7:0] SC_INVALID_SEC_STATE = 8'h20;
  localparam logic [7:0] SC_INVALID_NUM_RSC = 8'h21;
  localparam logic [7:0] SC_INVALID_RSC_ID = 8'h22;

  localparam status_t STATUS_OK = '0;

  // ==========================================================================
  // Host register decode
  // ==========================================================================

  typedef struct packed {
    func_t       func;
    qid_t        qid;
    logic        is_cq;
    logic        partial;  // not every strobe of the dword was set
    logic [15:0] value;
  } db_req_t;

  typedef struct packed {
    func_t       func;
    logic [31:0] cc;
    logic [31:0] aqa;
    logic [63:0] asq;
    logic [63:0] acq;
  } cc_evt_t;

  // MSI-X BAR access: one 32- or 64-bit access at a qword address
  typedef struct packed {
    func_t       func;
    logic        write;
    logic [14:3] qaddr;
    logic [63:0] wdata;
    logic [7:0]  strb;
  } msix_bar_req_t;

  typedef logic [63:0] msix_bar_rsp_t;

  // Function register row of the host BAR, writable bits only
  typedef struct packed {
    logic [23:0] cc;
    logic [11:0] acqs;
    logic [11:0] asqs;
    hpage_t      asq;
    hpage_t      acq;
  } regs_row_t;

  // ==========================================================================
  // Controller state
  // ==========================================================================

  typedef enum logic [1:0] {
    SHST_NORMAL   = 2'b00,
    SHST_OCCUR    = 2'b01,
    SHST_COMPLETE = 2'b10
  } shst_e;

  typedef struct packed {
    func_t func;
    logic  online;
  } online_req_t;

  typedef enum logic [1:0] {
    QCTL_CREATE_ADMIN = 2'd0,
    QCTL_CLEAR_FUNC   = 2'd1
  } qctl_op_e;

  typedef struct packed {
    qctl_op_e op;
    func_t    func;
    hpage_t   asq_page;
    hpage_t   acq_page;
    qptr_t    asqs;
    qptr_t    acqs;
  } qctl_req_t;

  // ==========================================================================
  // Resource manager
  // ==========================================================================

  typedef enum logic [2:0] {
    RSC_SET_COUNT       = 3'd0,
    RSC_ONLINE          = 3'd1,
    RSC_OFFLINE         = 3'd2,
    RSC_QUERY_FUNC      = 3'd3,
    RSC_QUERY_POOL      = 3'd4,
    RSC_PRIMARY_SET     = 3'd5,
    RSC_PRIMARY_RESTORE = 3'd6,
    RSC_QUERY_MAP       = 3'd7
  } rsc_op_e;

  typedef enum logic {
    RSC_VQ = 1'b0,
    RSC_VI = 1'b1
  } rsc_type_e;

  typedef enum logic [2:0] {
    RSC_OK               = 3'd0,
    RSC_ERR_NOT_OFFLINE  = 3'd1,
    RSC_ERR_TOO_MANY     = 3'd2,
    RSC_ERR_TOO_FEW      = 3'd3,
    RSC_ERR_INVALID_CTRL = 3'd4,
    RSC_ERR_SEQUENCE     = 3'd5
  } rsc_reason_e;

  typedef struct packed {
    rsc_op_e   op;
    func_t     func;
    rsc_type_e rtype;
    slot_t     count;
  } rsc_cmd_t;

  typedef struct packed {
    rsc_reason_e reason;
    logic [31:0] data;
  } rsc_rsp_t;

  // Forward map lookup, qid is the queue identifier or vector index
  typedef struct packed {
    func_t func;
    qid_t  qid;
  } map_req_t;

  typedef struct packed {
    logic  hit;
    slot_t slot;
  } map_rsp_t;

  // ==========================================================================
  // Queue contexts
  // ==========================================================================

  typedef enum logic [1:0] {
    PRIO_URGENT = 2'b00,
    PRIO_HIGH   = 2'b01,
    PRIO_MEDIUM = 2'b10,
    PRIO_LOW    = 2'b11
  } qprio_e;

  typedef enum logic [1:0] {
    QCMD_CREATE_SQ = 2'd0,
    QCMD_CREATE_CQ = 2'd1,
    QCMD_DELETE_SQ = 2'd2,
    QCMD_DELETE_CQ = 2'd3
  } qcmd_op_e;

  typedef struct packed {
    qcmd_op_e  op;
    func_t     func;
    qid_t      qid;
    hpage_t    base_page;
    qptr_t     qsize;  // entries minus one
    qid_t      cqid;
    qprio_e    prio;
    logic [10:0] iv;
    logic      ien;
    logic      pc;
  } qcmd_t;

  typedef enum logic [2:0] {
    QEVT_CREATE_SQ = 3'd0,
    QEVT_CREATE_CQ = 3'd1,
    QEVT_DELETE_SQ = 3'd2,
    QEVT_DELETE_CQ = 3'd3,
    QEVT_CLEAR_FUNC = 3'd4
  } qevt_op_e;

  // Broadcast of context changes, taken by every consumer in the cycle it is valid
  typedef struct packed {
    qevt_op_e op;
    slot_t    slot;
    func_t    func;
    qid_t     qid;
    hpage_t   base_page;
    qptr_t    qsize;
    slot_t    cq_slot;
    logic     is_admin;
    qprio_e   prio;
    slot_t    vi_slot;
    logic     ien;
  } qevt_t;

  typedef struct packed {
    slot_t slot;
    qptr_t tail;
  } sq_tail_evt_t;

  typedef struct packed {
    slot_t slot;
    qptr_t head;
  } cq_head_evt_t;

  // ==========================================================================
  // Firmware events
  // ==========================================================================

  typedef enum logic [4:0] {
    EVT_INVALID_DB_REG   = 5'd0,
    EVT_INVALID_DB_VALUE = 5'd1,
    EVT_SQE_FETCH_ERROR  = 5'd2,
    EVT_CQE_WRITE_ERROR  = 5'd3,
    EVT_CMD_TIMEOUT      = 5'd4,
    EVT_STRAY_CPL        = 5'd5,
    EVT_FUNC_RESET       = 5'd6,
    EVT_CC_ENABLE        = 5'd7,
    EVT_CC_DISABLE       = 5'd8,
    EVT_SHUTDOWN         = 5'd9,
    EVT_FLR              = 5'd10,
    EVT_RESET_DONE       = 5'd11,
    EVT_ABORT_DONE       = 5'd12
  } evt_code_e;

  typedef struct packed {
    evt_code_e   code;
    func_t       func;
    logic [15:0] info;
  } fw_evt_t;

  // ==========================================================================
  // Arbitration and fetch
  // ==========================================================================

  // A CQ slot and the generation of the CQ created in it
  localparam int unsigned CQ_GEN_W = 2;

  typedef logic [CQ_GEN_W-1:0] cq_gen_t;

  typedef struct packed {
    slot_t   slot;
    cq_gen_t gen;
  } cq_ref_t;

  typedef struct packed {
    slot_t       slot;
    func_t       func;
    qid_t        qid;
    cq_ref_t     cq;
    qptr_t       head;
    logic [3:0]  count;    // 1 to MAX_BURST_SQE
    logic        charged;  // cleared by a creation of its CQ slot
    logic        stale;    // set by a change of its SQ slot or function
  } grant_t;

  // SQ of a fetch slot, valid while the slot is not free
  typedef struct packed {
    logic  valid;
    slot_t sq;
  } fetch_slot_t;

  // Room of each destination: the mailbox for admin SQEs, the back end for I/O
  typedef struct packed {
    logic admin;
    logic io;
  } dest_room_t;

  // Dispatch queue places freed in one cycle, per destination
  typedef struct packed {
    logic [1:0] admin;
    logic [1:0] io;
  } disp_free_t;

  // Commands granted into one CQ, for its charge
  typedef struct packed {
    slot_t      cq;
    func_t      func;
    logic [3:0] count;
  } cq_charge_t;

  // SQEs a grant of an I/O SQ may still take, 0 while its CQ is capped
  typedef logic [3:0] cq_room_t;

  typedef struct packed {
    func_t      func;
    logic       release_rsv;  // 0 reserves, 1 gives back
    logic [3:0] count;
  } tag_rsv_t;

  typedef struct packed {
    slot_t slot;
    func_t func;
    qid_t  qid;
    qptr_t index;
    sqe_t  sqe;
  } sqe_land_t;

  // Per-function arbitration settings from firmware
  typedef struct packed {
    func_t      func;
    logic [7:0] weight;
    logic [2:0] burst;  // arbitration burst, log2
    logic [7:0] lpw;
    logic [7:0] mpw;
    logic [7:0] hpw;
  } arb_cfg_t;

  // ==========================================================================
  // Command tracker
  // ==========================================================================

  typedef struct packed {
    tag_t  tag;
    func_t func;
    qid_t  qid;
    sqe_t  sqe;
  } be_cmd_t;

  typedef struct packed {
    tag_t  tag;
    gen_t  gen;
    func_t func;
    sqe_t  sqe;
  } mbox_cmd_t;

  typedef struct packed {
    tag_t        tag;
    status_t     status;
    logic [31:0] dw0;
  } be_cpl_t;

  typedef struct packed {
    tag_t        tag;
    gen_t        gen;
    status_t     status;
    logic [31:0] dw0;
  } fw_cpl_t;

  typedef struct packed {
    logic  whole_func;
    func_t func;
    tag_t  tag;
  } be_abort_t;

  typedef struct packed {
    logic       by_func;  // 1: every tag of func, 0: one tag
    func_t      func;
    tag_t       tag;
  } fw_abort_t;

  typedef struct packed {
    func_t       func;
    logic [10:0] limit;
  } tag_cfg_t;

  typedef struct packed {
    tag_t tag;
    gen_t gen;
  } gen_chk_t;

  // With sgl set, prp1 holds bytes 31:24 of the SQE and prp2 bytes 39:32,
  // which together are SGL1
  typedef struct packed {
    tag_t  tag;
    gen_t  gen;
    func_t func;
    logic  sgl;
    haddr_t prp1;
    haddr_t prp2;
  } prp_ctx_t;

  typedef struct packed {
    tag_t        tag;
    func_t       func;
    slot_t       sq_slot;
    qid_t        sqid;
    cid_t        cid;
    status_t     status;
    logic [31:0] dw0;
    logic        drop;  // free the tag without a CQE
  } cpl_req_t;

  // ==========================================================================
  // Data transfers
  // ==========================================================================

  typedef enum logic {
    DIR_TO_HOST   = 1'b0,  // buffer to host memory, for host reads
    DIR_FROM_HOST = 1'b1   // host memory to buffer, for host writes
  } xfer_dir_e;

  typedef struct packed {
    tag_t              tag;
    xfer_dir_e         dir;
    handle_t           handle;
    logic [XOFF_W-1:0] offset;
    logic [LEN_DW_W-1:0] len_dw;
    logic [XTOT_W-1:0] total;
  } be_xfer_t;

  typedef struct packed {
    gen_t     gen;
    be_xfer_t xfer;
  } fw_xfer_t;

  // Back-end transfer request as the tracker forwards it
  typedef struct packed {
    logic     stray;   // the back end does not hold the tag, so no place of a function
    logic     failed;  // the command already has an error, so no DMA
    be_xfer_t xfer;
  } trk_xfer_t;

  typedef enum logic [3:0] {
    CHUNK_OK        = 4'd0,
    CHUNK_DATA_ERR  = 4'd1,
    CHUNK_PRP_ERR   = 4'd2,
    CHUNK_FENCED    = 4'd3,
    CHUNK_SGL_TYPE  = 4'd4,
    CHUNK_SGL_SEG   = 4'd5,
    CHUNK_SGL_NUM   = 4'd6,
    CHUNK_SGL_LEN   = 4'd7,
    CHUNK_SGL_GRAN  = 4'd8,
    CHUNK_STRAY     = 4'd9   // request for a tag the back end does not hold
  } chunk_status_e;

  // One host segment of a chunk. A PRP chunk has one or two, an SGL chunk
  // one or more. A bucket segment covers buffer bytes that a bit bucket
  // discards and moves no data.
  typedef struct packed {
    tag_t                tag;
    func_t               func;
    xfer_dir_e           dir;
    handle_t             handle;
    logic                from_fw;
    haddr_t              haddr;
    logic [9:0]          len;  // bytes, 4 to 512, dword multiple
    logic [8:0]          buf_off;  // byte offset of the segment in the buffer
    logic                first;
    logic                last;
    logic                bucket;
    chunk_status_e       skip;  // not CHUNK_OK: no DMA, done carries the error
  } seg_t;

  typedef struct packed {
    handle_t handle;
    tag_t    tag;
    logic    error;
  } xfer_done_t;

  // Room at the back-end transfer port, in requests
  localparam int unsigned ROOM_FUNC = 8;
  localparam int unsigned ROOM_TOTAL = 20;

  typedef struct packed {
    tag_t          tag;
    chunk_status_e status;
  } chunk_done_t;

  typedef struct packed {
    handle_t           handle;
    logic [BEAT_W-1:0] beat;
  } buf_rd_t;

  typedef struct packed {
    handle_t           handle;
    logic [BEAT_W-1:0] beat;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
  } buf_wr_t;

  // ==========================================================================
  // Completion and interrupts
  // ==========================================================================

  typedef struct packed {
    func_t func;
    slot_t vi_slot;
  } vec_evt_t;

  typedef struct packed {
    func_t      func;
    logic [7:0] thr;  // aggregation threshold, 0-based
    logic [7:0] time_100us;
  } coal_cfg_t;

  typedef struct packed {
    slot_t vi_slot;
    logic  cd;  // coalescing disabled
  } coal_vec_cfg_t;

  // ==========================================================================
  // Host master channels
  // ==========================================================================

  typedef struct packed {
    logic [M_ID_W-1:0]   id;
    haddr_t              addr;
    logic [7:0]          len;
    logic [M_USER_W-1:0] user;
  } axi_a_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } axi_w_t;

  typedef struct packed {
    logic [M_ID_W-1:0] id;
    logic [1:0]        resp;
  } axi_b_t;

  typedef struct packed {
    logic [M_ID_W-1:0] id;
    logic [DATA_W-1:0] data;
    logic [1:0]        resp;
    logic              last;
  } axi_r_t;

  // ==========================================================================
  // Completion engine pipeline
  // ==========================================================================

  localparam int unsigned CPL_EPOCH_W = 4;

  typedef logic [CPL_EPOCH_W-1:0] cpl_epoch_t;

  typedef enum logic [2:0] {
    CPL_OP_CPL     = 3'd0,
    CPL_OP_HEAD    = 3'd1,
    CPL_OP_RELEASE = 3'd2,
    CPL_OP_FLUSH   = 3'd3,
    CPL_OP_QEVT    = 3'd4,
    CPL_OP_ROTATE  = 3'd5,
    CPL_OP_RECAP   = 3'd6
  } cpl_op_e;

  typedef struct packed {
    cpl_op_e    op;
    slot_t      cq;
    cpl_req_t   cpl;
    qptr_t      head;
    qevt_t      qevt;
    logic       snap_valid;
    tag_t       snap_tag;
    logic       cred_job;
    logic       cred_free;
    logic       cred_ops;
  } cpl_pipe_t;

  typedef struct packed {
    hpage_t base;
    qptr_t  qsize;
    slot_t  vi;
    logic   ien;
  } cpl_cfg_t;

  typedef struct packed {
    func_t       func;
    slot_t       sq_slot;
    qid_t        sqid;
    cid_t        cid;
    status_t     status;
    logic [31:0] dw0;
    qptr_t       sq_head;
    cpl_epoch_t  epoch;
  } cpl_park_t;

  typedef struct packed {
    cpl_op_e op;
    slot_t   cq;
  } cpl_ops_t;

  // Charge of one CQ and parking cap, up to every tag of the block
  localparam int unsigned PARK_CNT_W = TAG_W + 1;

  typedef logic [PARK_CNT_W-1:0] park_cnt_t;

  // Cap in force of every admin CQ
  localparam int unsigned ADMIN_CQ_CAP = 16;

  typedef struct packed {
    qptr_t     head;
    qptr_t     tail;
    logic      phase;
    tag_t      wl_tail;
    logic      rel_pend;
    cq_gen_t   gen;
    logic      admin;
  } cpl_cq_row_t;

  typedef struct packed {
    func_t     func;
    park_cnt_t cap;  // 0 turns the cap off
  } park_cap_cfg_t;

  // ==========================================================================
  // Power
  // ==========================================================================

  typedef enum logic [2:0] {
    UNIT_FETCH = 3'd0,  // arbiter and SQ fetch
    UNIT_TRK   = 3'd1,
    UNIT_PRP   = 3'd2,
    UNIT_DM    = 3'd3,
    UNIT_CPL   = 3'd4,
    UNIT_MSIX  = 3'd5
  } unit_e;

  localparam int unsigned NUM_GATED = 6;

  typedef struct packed {
    func_t      func;
    logic [4:0] ps;  // power state
  } ps_cfg_t;

  typedef struct packed {
    logic [15:0] idle_cycles;  // unit idle cycles before gating
    logic [31:0] apst_idle;  // function idle cycles before a non-operational state
    logic        apst_en;
  } pwr_cfg_t;

  // ==========================================================================
  // Context events against a grant or read
  // ==========================================================================

  // A change of its SQ slot or a clear of its function makes a grant stale
  function automatic logic qevt_stales(input qevt_op_e op, input slot_t evt_slot,
                                       input func_t evt_func, input slot_t sq, input func_t func);
    return ((op inside {QEVT_CREATE_SQ, QEVT_DELETE_SQ}) && (sq == evt_slot))
        || ((op == QEVT_CLEAR_FUNC) && (func == evt_func));
  endfunction

  // A creation of its CQ slot leaves a grant's give-back uncharged
  function automatic logic qevt_uncharges(input qevt_op_e op, input slot_t evt_slot,
                                          input slot_t cq);
    return (op == QEVT_CREATE_CQ) && (cq == evt_slot);
  endfunction

  // ==========================================================================
  // Slot limits
  // ==========================================================================

  // A limit of 0, or one above the pool, sets no bound
  function automatic logic limit_reached(input logic [5:0] held, input logic [5:0] limit);
    return (limit != '0) && (held >= limit);
  endfunction

  // ==========================================================================
  // Function fence
  // ==========================================================================

  // A function number beyond the build is never fenced
  function automatic logic func_fenced(input logic [NUM_FUNC_MAX-1:0] fence,
                                       input logic [FUNC_W-1:0] func, input int unsigned num_func);
    return (32'(func) < num_func) && fence[func];
  endfunction

  // Tracker per-tag state, one row a tag
  localparam int unsigned TRK_CHUNK_W = 7;

  // Status set by the block, which replaces the completion's status
  typedef enum logic [3:0] {
    LS_NONE          = 4'd0,
    LS_INVALID_FIELD = 4'd1,
    LS_DATA_ERROR    = 4'd2,
    LS_PRP_ERROR     = 4'd3,
    LS_SGL_TYPE      = 4'd4,
    LS_SGL_SEG       = 4'd5,
    LS_SGL_NUM       = 4'd6,
    LS_SGL_LEN       = 4'd7,
    LS_SGL_GRAN      = 4'd8
  } trk_lstat_e;

  // A fenced chunk is recorded as a data error
  function automatic trk_lstat_e chunk_lstat(input chunk_status_e status);
    unique case (status)
      CHUNK_PRP_ERR:  return LS_PRP_ERROR;
      CHUNK_SGL_TYPE: return LS_SGL_TYPE;
      CHUNK_SGL_SEG:  return LS_SGL_SEG;
      CHUNK_SGL_NUM:  return LS_SGL_NUM;
      CHUNK_SGL_LEN:  return LS_SGL_LEN;
      CHUNK_SGL_GRAN: return LS_SGL_GRAN;
      default:        return LS_DATA_ERROR;
    endcase
  endfunction

  function automatic logic [7:0] lstat_sc(input trk_lstat_e lstat);
    unique case (lstat)
      LS_INVALID_FIELD: return SC_INVALID_FIELD;
      LS_PRP_ERROR:     return SC_PRP_OFFSET_INVALID;
      LS_SGL_TYPE:      return SC_SGL_TYPE_INVALID;
      LS_SGL_SEG:       return SC_INVALID_SGL_SEG;
      LS_SGL_NUM:       return SC_INVALID_SGL_NUM;
      LS_SGL_LEN:       return SC_DATA_SGL_LEN;
      LS_SGL_GRAN:      return SC_SGL_GRAN_INVALID;
      default:          return SC_DATA_XFER_ERROR;
    endcase
  endfunction

  typedef struct packed {
    logic                   busy;
    gen_t                   gen;
    func_t                  func;
    logic                   admin;
    logic                   aer;
    logic                   bedisp;  // dispatched to the back end
    logic                   fwheld;  // held by firmware
    logic                   done;  // completion arrived
    trk_lstat_e             lstat;  // status set by the block
    logic                   tag_abort;  // single-tag abort outstanding
    logic                   fwait;  // free waits for an abort acknowledgement
    logic                   tout;  // timeout reported
    logic                   quar;  // taken back from firmware, quarantined
    logic                   acked;  // quarantine acknowledged before the free
    logic                   mbdisp;  // delivered to the mailbox
  } trk_row_t;

  // Word of the per-tag state RAM
  typedef struct packed {
    trk_row_t               row;
    logic [TRK_CHUNK_W-1:0] chunks;  // chunks in flight
  } trk_word_t;

  // Narrow copies for the sweep, the timeout scan and the generation check
  typedef struct packed {
    logic  busy;
    func_t func;
    logic  fwheld;
    logic  done;
    logic  fwait;
  } trk_sweep_row_t;

  typedef struct packed {
    logic busy;
    gen_t gen;
    logic admin;
    logic aer;
    logic bedisp;
    logic fwheld;
    logic done;
    logic tout;
  } trk_scan_row_t;

  typedef struct packed {
    logic busy;
    gen_t gen;
    logic done;
  } trk_gen_row_t;

  // Events of the tracker pipeline
  typedef enum logic [4:0] {
    TRK_EV_BE_CPL      = 5'd0,
    TRK_EV_FW_CPL      = 5'd1,
    TRK_EV_CHUNK_START = 5'd2,
    TRK_EV_CHUNK_DONE  = 5'd3,
    TRK_EV_TAG_FREE    = 5'd4,
    TRK_EV_ABORT_ACK   = 5'd5,
    TRK_EV_FW_ABORT    = 5'd6,
    TRK_EV_IMMEDIATE   = 5'd7,
    TRK_EV_BE_DROP     = 5'd8,
    TRK_EV_MBOX_DROP   = 5'd9,
    TRK_EV_SWEEP       = 5'd10,
    TRK_EV_TIMEOUT     = 5'd11,
    TRK_EV_BE_XFER     = 5'd12,
    TRK_EV_EVT_ACK     = 5'd13,
    TRK_EV_ALLOC       = 5'd14,
    TRK_EV_BE_DISP     = 5'd15,
    TRK_EV_MB_DISP     = 5'd16
  } trk_event_e;

  typedef struct packed {
    trk_event_e    ev;
    tag_t          tag;
    gen_t          gen;
    func_t         func;
    logic          whole;  // whole-function abort or acknowledgement
    logic          admin;
    logic          aer;
    logic          imm;  // allocation of an immediate completion
    status_t       status;
    logic [31:0]   dw0;
    chunk_status_e cstat;
    be_xfer_t      xfer;
    logic          refuse;  // request made while the back end did not hold its tag
  } trk_event_t;

  // Acknowledgement of EVT_FUNC_RESET from firmware
  typedef struct packed {
    tag_t tag;
    gen_t gen;
  } evt_ack_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
