// Flaxen-NVMe shared definitions

package fxn_pkg;

  // Configuration
  typedef struct packed {
    int unsigned num_qp;
    int unsigned num_ns;
    int unsigned num_tenant;
    int unsigned num_slot;
    int unsigned num_tag;
    int unsigned num_bucket;
    int unsigned buf_lines;
    int unsigned chunk_lines;
    int unsigned fetch_slots;
    int unsigned max_burst;
    int unsigned fifo_depth;
  } fxn_cfg_t;

  localparam fxn_cfg_t FXN_CFG_FULL = '{
      num_qp: 129,
      num_ns: 32,
      num_tenant: 32,
      num_slot: 512,
      num_tag: 512,
      num_bucket: 1024,
      buf_lines: 4096,
      chunk_lines: 8,
      fetch_slots: 16,
      max_burst: 8,
      fifo_depth: 4
  };

  // Formal build: 3 queue pairs, 8 commands, 2 namespaces, 4 lock buckets
  localparam fxn_cfg_t FXN_CFG_REDUCED = '{
      num_qp: 3,
      num_ns: 2,
      num_tenant: 2,
      num_slot: 8,
      num_tag: 8,
      num_bucket: 4,
      buf_lines: 256,
      chunk_lines: 8,
      fetch_slots: 2,
      max_burst: 8,
      fifo_depth: 2
  };

  // Field widths, sized for the full configuration
  localparam int unsigned QID_W = 8;
  localparam int unsigned NS_W = 5;
  localparam int unsigned TENANT_W = 5;
  localparam int unsigned SLOT_W = 9;
  localparam int unsigned TAG_W = 9;
  localparam int unsigned BUCKET_W = 10;
  localparam int unsigned LINE_W = 12;
  localparam int unsigned CHUNK_W = 9;
  localparam int unsigned VEC_W = 8;
  localparam int unsigned QIDX_W = 16;
  localparam int unsigned CID_W = 16;
  localparam int unsigned LBA_W = 64;
  localparam int unsigned NLB_W = 16;
  localparam int unsigned BLKCNT_W = 17;
  localparam int unsigned NSZE_W = 48;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned BYTES_W = 32;
  localparam int unsigned HDATA_W = 512;
  localparam int unsigned HSTRB_W = HDATA_W / 8;
  localparam int unsigned META_W = 64;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned LITE_ADDR_W = 17;
  localparam int unsigned LITE_DATA_W = 32;
  localparam int unsigned MSIX_DATA_W = 32;
  localparam int unsigned SQE_W = 512;
  localparam int unsigned CQE_W = 128;
  localparam int unsigned SEG_LEN_W = 13;
  localparam int unsigned CTAG_W = 16;
  localparam int unsigned STATUS_W = 15;
  localparam int unsigned EVT_CODE_W = 8;
  localparam int unsigned EVT_ARG_W = 16;

  typedef logic [QID_W-1:0] qid_t;
  typedef logic [NS_W-1:0] ns_t;
  typedef logic [TENANT_W-1:0] tenant_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [QIDX_W-1:0] qidx_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LBA_W-1:0] lba_t;
  typedef logic [BLKCNT_W-1:0] blkcnt_t;
  typedef logic [BYTES_W-1:0] bytes_t;
  typedef logic [VEC_W-1:0] vec_t;

  // Host AXI read ID split
  localparam int unsigned AXI_ID_FETCH_BASE = 0;
  localparam int unsigned AXI_ID_FETCH_NUM = 16;
  localparam int unsigned AXI_ID_WALK_BASE = 16;
  localparam int unsigned AXI_ID_WALK_NUM = 8;
  localparam int unsigned AXI_ID_DATA_BASE = 24;
  localparam int unsigned AXI_ID_DATA_NUM = 40;
  localparam logic [AXI_ID_W-1:0] AXI_ID_WRITE = '0;

  localparam int unsigned HOST_PAGE_BYTES = 4096;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned SQE_BYTES = 64;
  localparam int unsigned CQE_BYTES = 16;

  // AXI response codes
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // NVM Command Set I/O opcodes
  typedef enum logic [7:0] {
    OPC_FLUSH = 8'h00,
    OPC_WRITE = 8'h01,
    OPC_READ = 8'h02,
    OPC_WRITE_UNCORR = 8'h04,
    OPC_COMPARE = 8'h05,
    OPC_WRITE_ZEROES = 8'h08,
    OPC_DSM = 8'h09,
    OPC_VERIFY = 8'h0C,
    OPC_COPY = 8'h19
  } io_opcode_e;

  typedef enum logic [1:0] {
    FUSE_NONE = 2'b00,
    FUSE_FIRST = 2'b01,
    FUSE_SECOND = 2'b10,
    FUSE_RSVD = 2'b11
  } fuse_e;

  // Queue priority classes, QPRIO encoding
  typedef enum logic [1:0] {
    PRIO_URGENT = 2'b00,
    PRIO_HIGH = 2'b01,
    PRIO_MEDIUM = 2'b10,
    PRIO_LOW = 2'b11
  } prio_e;

  // Completion status, laid out as CQE DW3 bits 31:17
  typedef struct packed {
    logic dnr;
    logic more;
    logic [1:0] crd;
    logic [2:0] sct;
    logic [7:0] sc;
  } status_t;

  localparam logic [2:0] SCT_GENERIC = 3'h0;
  localparam logic [2:0] SCT_CMD_SPECIFIC = 3'h1;
  localparam logic [2:0] SCT_MEDIA = 3'h2;

  // Generic command status
  localparam logic [7:0] SC_SUCCESS = 8'h00;
  localparam logic [7:0] SC_INVALID_OPCODE = 8'h01;
  localparam logic [7:0] SC_INVALID_FIELD = 8'h02;
  localparam logic [7:0] SC_DATA_XFER_ERROR = 8'h04;
  localparam logic [7:0] SC_INTERNAL_ERROR = 8'h06;
  localparam logic [7:0] SC_ABORT_SQ_DELETION = 8'h08;
  localparam logic [7:0] SC_ABORT_FAILED_FUSED = 8'h09;
  localparam logic [7:0] SC_ABORT_MISSING_FUSED = 8'h0A;
  localparam logic [7:0] SC_INVALID_NS_FORMAT = 8'h0B;
  localparam logic [7:0] SC_INVALID_SGL_SEG = 8'h0D;
  localparam logic [7:0] SC_INVALID_SGL_NUM = 8'h0E;
  localparam logic [7:0] SC_SGL_DATA_LEN = 8'h0F;
  localparam logic [7:0] SC_SGL_MD_LEN = 8'h10;
  localparam logic [7:0] SC_SGL_TYPE = 8'h11;
  localparam logic [7:0] SC_PRP_OFFSET = 8'h13;
  localparam logic [7:0] SC_SGL_OFFSET = 8'h16;
  localparam logic [7:0] SC_LBA_RANGE = 8'h80;

  // Command specific status
  localparam logic [7:0] SC_INVALID_PI = 8'h81;
  localparam logic [7:0] SC_CMD_SIZE_LIMIT = 8'h83;

  // Media and data integrity status
  localparam logic [7:0] SC_WRITE_FAULT = 8'h80;
  localparam logic [7:0] SC_UNRECOVERED_READ = 8'h81;
  localparam logic [7:0] SC_GUARD_CHECK = 8'h82;
  localparam logic [7:0] SC_APPTAG_CHECK = 8'h83;
  localparam logic [7:0] SC_REFTAG_CHECK = 8'h84;
  localparam logic [7:0] SC_COMPARE_FAILURE = 8'h85;
  localparam logic [7:0] SC_DEALLOCATED = 8'h87;

  // Controller configuration as seen by the units
  typedef struct packed {
    logic valid;
    tenant_t tenant;
    logic lba_4k;
    logic [6:0] md_bytes;
    logic extended;
    logic [1:0] pi_type;
    logic guard32;
    logic dulbe;
    logic boundary_en;
    logic mam;
    logic [4:0] granule_shift;
    logic [NSZE_W-1:0] nsze;
    logic [15:0] nabo;
    logic [15:0] awun;
    logic [15:0] awupf;
    logic [15:0] acwu;
    logic [15:0] mssrl;
    logic [7:0] msrc;
    logic [31:0] mcl;
    logic [BUCKET_W-1:0] bucket_base;
    logic [3:0] bucket_shift;
    logic [31:0] read_pattern;
    logic rate_hard;
    logic rate_en;
    logic [7:0] wr_bw_ratio;
    logic [7:0] wr_iops_ratio;
    logic [23:0] bw_limit;
    logic [23:0] iops_limit;
  } ns_cfg_t;

  typedef struct packed {
    logic [SLOT_W:0] slot_quota;
    logic [CHUNK_W:0] credit_cap;
    logic [19:0] read_cap;
    logic [20:0] media_cap;
  } tenant_cfg_t;

  typedef struct packed {
    logic wrr_en;
    logic [7:0] high_weight;
    logic [7:0] medium_weight;
    logic [7:0] low_weight;
    logic [2:0] burst;
  } arb_cfg_t;

  typedef struct packed {
    logic [3:0] mdts;
    bytes_t admit_window;
    logic [19:0] read_cap;
    logic [19:0] coal_tick;
  } io_cfg_t;

  typedef struct packed {
    logic coal_disable;
    logic [7:0] threshold;
    logic [7:0] time_units;
  } vec_cfg_t;

  // Firmware events
  typedef enum logic [EVT_CODE_W-1:0] {
    EVT_NONE = 8'h00,
    EVT_DB_INVALID_REG = 8'h01,
    EVT_DB_INVALID_VALUE = 8'h02,
    EVT_SQ_FETCH_ERROR = 8'h03,
    EVT_CQ_WRITE_ERROR = 8'h04,
    EVT_QCMD_DONE = 8'h05,
    EVT_SQ_DELETED = 8'h06,
    EVT_ADMIN_CMD = 8'h07,
    EVT_CTRL_STOPPED = 8'h08,
    EVT_CTRL_CLEARED = 8'h09,
    EVT_CTRL_READY = 8'h0A,
    EVT_MSIX_WRITE_ERROR = 8'h0B
  } event_code_e;

  typedef struct packed {
    logic [EVT_CODE_W-1:0] code;
    logic [EVT_ARG_W-1:0] arg;
  } event_t;

  // Doorbell write from the register block
  typedef struct packed {
    logic is_cq;
    qid_t qid;
    qidx_t value;
  } doorbell_t;

  // Queue management commands
  typedef enum logic [2:0] {
    QCMD_NONE = 3'd0,
    QCMD_CREATE_SQ = 3'd1,
    QCMD_CREATE_CQ = 3'd2,
    QCMD_DELETE_SQ = 3'd3,
    QCMD_DELETE_CQ = 3'd4
  } qcmd_op_e;

  typedef enum logic [3:0] {
    QST_OK = 4'd0,
    QST_INVALID_QID = 4'd1,
    QST_QUEUE_EXISTS = 4'd2,
    QST_QUEUE_ABSENT = 4'd3,
    QST_CQ_IN_USE = 4'd4,
    QST_INVALID_CQ = 4'd5,
    QST_INVALID_SIZE = 4'd6,
    QST_INVALID_BASE = 4'd7,
    QST_NOT_READY = 4'd8
  } qcmd_status_e;

  typedef struct packed {
    qcmd_op_e op;
    qid_t qid;
    qidx_t size;
    addr_t base;
    qid_t cqid;
    tenant_t tenant;
    prio_e prio;
    vec_t vector;
    logic irq_en;
  } qcmd_t;

  typedef struct packed {
    qid_t qid;
    qcmd_op_e op;
    qcmd_status_e status;
  } qcmd_rsp_t;

  // SQ fetch grant between fetch and queue context
  localparam int unsigned BURST_W = 4;

  typedef struct packed {
    qid_t qid;
    logic [BURST_W-1:0] max_count;
  } fetch_req_t;

  typedef struct packed {
    qid_t qid;
    addr_t addr;
    logic [BURST_W-1:0] count;
    qidx_t first_index;
    logic to_tail;
    tenant_t tenant;
    qid_t cqid;
    qidx_t next_index;
  } fetch_gnt_t;

  // CQ entry reservation between completion and queue context
  typedef struct packed {
    qid_t cqid;
    qid_t sqid;
  } cq_req_t;

  typedef struct packed {
    qid_t cqid;
    qid_t sqid;
    logic ok;
    addr_t addr;
    logic phase;
    qidx_t sq_head;
    vec_t vector;
    logic irq_en;
  } cq_gnt_t;

  // Fetched entry toward decode
  typedef struct packed {
    logic [SQE_W-1:0] sqe;
    qid_t qid;
    qidx_t index;
    slot_t slot;
    tenant_t tenant;
    qid_t cqid;
    logic at_tail;
  } sqe_t;

  // Slot release toward fetch
  typedef struct packed {
    slot_t slot;
    tenant_t tenant;
    qid_t sqid;
  } slot_free_t;

  // Command context, written once per slot by decode
  typedef struct packed {
    slot_t slot;
    qid_t sqid;
    qid_t cqid;
    logic [CID_W-1:0] cid;
    tenant_t tenant;
    logic [7:0] opcode;
    fuse_e fuse;
    logic [1:0] psdt;
    logic [31:0] nsid;
    ns_t ns;
    addr_t mptr;
    addr_t prp1;
    addr_t prp2;
    lba_t slba;
    logic [NLB_W-1:0] nlb;
    logic fua;
    logic lr;
    logic [3:0] prinfo;
    logic [31:0] cdw2;
    logic [31:0] cdw3;
    logic [31:0] cdw10;
    logic [31:0] cdw11;
    logic [31:0] cdw12;
    logic [31:0] cdw13;
    logic [31:0] cdw14;
    logic [31:0] cdw15;
    bytes_t data_bytes;
    bytes_t meta_bytes;
  } cmd_ctx_t;

  // Completion request from decode, tracker or the admin mailbox
  typedef struct packed {
    slot_t slot;
    status_t status;
    logic [31:0] dw0;
  } cpl_req_t;

  // Admin command toward the firmware mailbox
  typedef struct packed {
    slot_t slot;
    logic [SQE_W-1:0] sqe;
  } admin_cmd_t;

  // Admission
  typedef struct packed {
    slot_t slot;
    slot_t second_slot;
    logic fused;
    qid_t sqid;
    ns_t ns;
    tenant_t tenant;
    logic is_write;
    bytes_t bytes;
    blkcnt_t blocks;
  } adm_req_t;

  typedef struct packed {
    slot_t slot;
    slot_t second_slot;
    logic fused;
    logic abort;
    qid_t sqid;
    ns_t ns;
    tenant_t tenant;
    bytes_t bytes;
  } adm_cmd_t;

  // Command length for the rate limiter's command share, wide enough for a Copy
  localparam int unsigned CMD_BLOCKS_W = 24;

  typedef logic [CMD_BLOCKS_W-1:0] cmd_blocks_t;

  // Piece admission request from the tracker, in command order per namespace
  typedef struct packed {
    ns_t ns;
    bytes_t bytes;
    logic is_write;
    logic first;
    logic fused;
    cmd_blocks_t command_blocks;
    cmd_blocks_t left_before;
    cmd_blocks_t left_after;
    logic copy;
  } piece_req_t;

  // Pieces
  typedef enum logic [3:0] {
    POP_READ = 4'd1,
    POP_WRITE = 4'd2,
    POP_COMPARE = 4'd3,
    POP_VERIFY = 4'd4,
    POP_FLUSH = 4'd5,
    POP_WRITE_ZEROES = 4'd6,
    POP_WRITE_UNCORR = 4'd7,
    POP_DEALLOCATE = 4'd8,
    POP_CAW = 4'd9,
    POP_COPY_READ = 4'd10,
    POP_COPY_WRITE = 4'd11,
    POP_LIST = 4'd12,
    POP_ZEROES_PI = 4'd13
  } piece_op_e;

  typedef struct packed {
    tag_t tag;
    slot_t slot;
    slot_t second_slot;
    ns_t ns;
    tenant_t tenant;
    piece_op_e op;
    lba_t slba;
    blkcnt_t nblk;
    blkcnt_t blk_offset;
    logic last;
  } piece_t;

  // Buffer credit grant, reported back to the tracker
  typedef struct packed {
    tag_t tag;
    tenant_t tenant;
    piece_op_e op;
  } piece_credit_t;

  // Piece events toward the tracker
  typedef enum logic [2:0] {
    PEV_WR_LANDED = 3'd0,
    PEV_HOST_DONE = 3'd1,
    PEV_MEDIA_DONE = 3'd2,
    PEV_WR_SENT = 3'd3,
    PEV_CMP_DONE = 3'd4,
    PEV_LIST_DONE = 3'd5
  } piece_event_e;

  // Block index of the lowest failing block of the piece, zero without an error
  typedef struct packed {
    tag_t tag;
    piece_event_e kind;
    status_t status;
    logic [NLB_W-1:0] blk;
  } piece_evt_t;

  // Region locks
  typedef enum logic {
    LOCK_SHARED = 1'b0,
    LOCK_EXCL = 1'b1
  } lock_mode_e;

  typedef logic [BUCKET_W-1:0] bucket_t;

  // Two buckets are taken in index order, bucket0 below bucket1
  typedef struct packed {
    tag_t tag;
    ns_t ns;
    lock_mode_e mode;
    logic two;
    bucket_t bucket0;
    bucket_t bucket1;
  } lock_acq_t;

  typedef struct packed {
    tag_t tag;
    ns_t ns;
    logic two;
    bucket_t bucket0;
    bucket_t bucket1;
  } lock_rel_t;

  // Protection information on media-format block streams
  typedef enum logic [1:0] {
    PI_PASS = 2'd0,
    PI_CHECK = 2'd1,
    PI_INSERT = 2'd2
  } pi_mode_e;

  localparam int unsigned PI_REF_W = 80;

  // Settings of one block, constant over its beats
  typedef struct packed {
    pi_mode_e mode;
    logic chk_guard;
    logic chk_app;
    logic chk_ref;
    logic [1:0] pi_type;
    logic guard32;
    logic lba_4k;
    logic [6:0] md_bytes;
    logic [PI_REF_W-1:0] ref_tag;
    logic [15:0] app_tag;
    logic [15:0] app_mask;
  } pi_ctl_t;

  typedef struct packed {
    logic guard;
    logic app;
    logic ref_tag;
  } pi_err_t;

  // Media command from the tracker
  typedef struct packed {
    tag_t tag;
    tenant_t tenant;
    piece_op_e op;
    ns_t ns;
    lba_t slba;
    logic [NLB_W-1:0] nlb;
    logic fua;
    logic lr;
    logic deac;
  } med_cmd_t;

  // Media read block, routed to the data mover
  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0] meta;
    tag_t tag;
    logic [NLB_W-1:0] blk_idx;
    logic err;
    logic last;
  } med_beat_t;

  // Media port opcodes and status
  typedef enum logic [3:0] {
    MOP_READ = 4'd1,
    MOP_WRITE = 4'd2,
    MOP_FLUSH = 4'd3,
    MOP_WRITE_ZEROES = 4'd4,
    MOP_WRITE_UNCORR = 4'd5,
    MOP_DEALLOCATE = 4'd6
  } media_op_e;

  typedef enum logic [3:0] {
    MST_OK = 4'd0,
    MST_WRITE_FAULT = 4'd1,
    MST_UNRECOVERED_READ = 4'd2,
    MST_ABORTED = 4'd3,
    MST_INTERNAL = 4'd4
  } media_status_e;

  // Host segments from the walker
  typedef struct packed {
    tag_t tag;
    slot_t slot;
    logic is_meta;
    bytes_t offset;
    bytes_t length;
  } seg_req_t;

  typedef struct packed {
    tag_t tag;
    addr_t addr;
    logic [SEG_LEN_W-1:0] length;
    logic last;
    logic err;
    status_t status;
    logic bucket;
    logic sgl;
  } seg_t;

  // Host AXI client channels
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    addr_t addr;
    logic [AXI_LEN_W-1:0] len;
  } axi_ar_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [HDATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    addr_t addr;
    logic [AXI_LEN_W-1:0] len;
    tenant_t tenant;
    logic [CTAG_W-1:0] ctag;
  } hrd_req_t;

  typedef struct packed {
    logic [CTAG_W-1:0] ctag;
    logic [AXI_LEN_W-1:0] beat;
    logic [HDATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } hrd_beat_t;

  typedef struct packed {
    addr_t addr;
    logic [AXI_LEN_W-1:0] len;
    slot_t slot;
  } hwr_req_t;

  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [HSTRB_W-1:0] strb;
    logic last;
  } hwr_beat_t;

  typedef struct packed {
    addr_t addr;
    logic [CQE_W-1:0] cqe;
    slot_t slot;
  } cqe_wr_t;

  typedef struct packed {
    logic is_cqe;
    slot_t slot;
    logic err;
  } wr_rsp_t;

  // MSI-X table read by the completion unit
  typedef struct packed {
    addr_t addr;
    logic [MSIX_DATA_W-1:0] data;
  } msix_entry_t;

  function automatic status_t make_status(input logic [2:0] sct, input logic [7:0] sc,
                                          input logic dnr);
    status_t status;
    status.dnr = dnr;
    status.more = 1'b0;
    status.crd = 2'b00;
    status.sct = sct;
    status.sc = sc;
    return status;
  endfunction

  localparam status_t STATUS_SUCCESS = '0;

  // Host lists landed in the buffer, read back by line and ended by the engine that owns them
  localparam int unsigned LIST_LINE_W = 7;

  typedef struct packed {
    tag_t tag;
    slot_t slot;
    status_t status;
    logic [5:0] offset;
  } list_landed_t;

  typedef struct packed {
    tag_t tag;
    logic [LIST_LINE_W-1:0] line;
    logic is_end;
    status_t status;
    slot_t slot;
    logic detached;
    logic keep;
  } list_req_t;

  // Data pointer kinds (PSDT)
  localparam logic [1:0] PSDT_PRP = 2'b00;
  localparam logic [1:0] PSDT_SGL = 2'b01;
  localparam logic [1:0] PSDT_SGL_META = 2'b10;
  localparam logic [1:0] PSDT_RESERVED = 2'b11;

  // SGL descriptor identifier
  localparam logic [3:0] SGL_TYPE_DATA = 4'h0;
  localparam logic [3:0] SGL_TYPE_BUCKET = 4'h1;
  localparam logic [3:0] SGL_TYPE_SEGMENT = 4'h2;
  localparam logic [3:0] SGL_TYPE_LAST = 4'h3;
  localparam logic [3:0] SGL_SUBTYPE_ADDRESS = 4'h0;
  localparam logic [3:0] SGL_SUBTYPE_OFFSET = 4'h1;

  // Walker read IDs: PRP lists, then SGL segments
  localparam int unsigned AXI_ID_PRP_NUM = 4;
  localparam int unsigned AXI_ID_SGL_BASE = AXI_ID_WALK_BASE + AXI_ID_PRP_NUM;
  localparam int unsigned AXI_ID_SGL_NUM = AXI_ID_WALK_NUM - AXI_ID_PRP_NUM;

  // Copy engine channels
  localparam int unsigned RANGE_IDX_W = 8;
  localparam int unsigned COPY_VCHUNK_W = CHUNK_W + 1;
  localparam int unsigned COPY_NBLK_W = 11;

  // Destination piece as the data mover grants its staging credit
  typedef struct packed {
    tag_t tag;
    slot_t slot;
    tenant_t tenant;
    logic [COPY_VCHUNK_W-1:0] vbase;
    logic [CHUNK_W-1:0] chunks;
    logic [COPY_NBLK_W-1:0] blocks;
    logic lba_4k;
  } copy_piece_t;

  typedef enum logic [1:0] {
    STAGE_LAND = 2'd0,
    STAGE_RECORD = 2'd1,
    STAGE_FREE = 2'd2
  } copy_stage_e;

  // Staging region requests: where a source read lands, the write record, or a region freed unwritten
  typedef struct packed {
    copy_stage_e kind;
    tag_t tag;
    tenant_t tenant;
    logic [COPY_VCHUNK_W-1:0] vbase;
    logic [CHUNK_W-1:0] chunks;
    logic [COPY_NBLK_W-1:0] blocks;
    logic lba_4k;
  } copy_stage_t;

  // Start of a Copy's destination run, or the end of a walk that lets the next piece be requested
  typedef struct packed {
    ns_t ns;
    slot_t slot;
    logic resume;
    blkcnt_t blocks;
  } copy_go_t;

  // Lock grant or media response of a source read
  typedef struct packed {
    tag_t tag;
    logic grant;
    status_t status;
    logic [NLB_W-1:0] blk;
  } copy_note_t;

  // Staged piece ready for its write, cut before block cut when status fails
  typedef struct packed {
    tag_t tag;
    status_t status;
    logic [NLB_W-1:0] cut;
    logic [RANGE_IDX_W-1:0] fail_range;
    logic [RANGE_IDX_W-1:0] low_range;
  } copy_step_t;

  // Checks of a source read: as the read asks, and as the destination write will ask
  typedef struct packed {
    tag_t tag;
    pi_ctl_t ctl;
    pi_ctl_t check_ctl;
  } pi_set_t;

endpackage
