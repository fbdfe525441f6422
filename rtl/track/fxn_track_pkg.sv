// Tracker internal types

package fxn_track_pkg;
  import fxn_pkg::*;

  // Blocks left to the next granule edge are clamped here, above any command length
  localparam int unsigned EDGE_W = BLKCNT_W;
  localparam logic [EDGE_W-1:0] EDGE_FAR = '1;

  // Pieces hold at most 64 KiB of block data
  localparam logic [BLKCNT_W-1:0] CAP_512 = BLKCNT_W'(128);
  localparam logic [BLKCNT_W-1:0] CAP_4K = BLKCNT_W'(16);

  // Lock granule index, wide enough for any namespace size
  localparam int unsigned GRANULE_W = NSZE_W;
  typedef logic [GRANULE_W-1:0] granule_t;

  typedef enum logic [3:0] {
    KIND_NONE = 4'd0,
    KIND_READ = 4'd1,
    KIND_WRITE = 4'd2,
    KIND_FLUSH = 4'd3,
    KIND_FLUSH_ALL = 4'd4,
    KIND_COMPARE = 4'd5,
    KIND_CAW = 4'd6,
    KIND_VERIFY = 4'd7,
    KIND_ZEROES = 4'd8,
    KIND_UNCORR = 4'd9,
    KIND_DSM = 4'd10,
    KIND_COPY = 4'd11,
    KIND_ZEROES_PI = 4'd12
  } cmd_kind_e;

  // Per-slot fields kept from the context broadcast
  typedef struct packed {
    cmd_kind_e kind;
    lba_t slba;
    logic [NLB_W-1:0] nlb;
    logic fua;
    logic lr;
    tenant_t tenant;
    qid_t sqid;
    logic deac;
  } trk_ctx_t;

  // Command handed to the splitter when its namespace turn starts
  typedef struct packed {
    slot_t slot;
    slot_t second_slot;
    cmd_kind_e kind;
    lba_t slba;
    blkcnt_t blocks;
    logic [EDGE_W-1:0] to_edge;
    logic [4:0] granule_shift;
    logic lba_4k;
    tenant_t tenant;
    logic fua;
    logic lr;
    granule_t granule;
    logic spans;
    logic atomic;
    logic multi;
    qid_t sqid;
    logic deac;
  } trk_load_t;

  // Piece leaving the splitter
  typedef struct packed {
    tag_t tag;
    slot_t slot;
    slot_t second_slot;
    piece_op_e op;
    ns_t ns;
    ns_t home_ns;
    tenant_t tenant;
    lba_t slba_base;
    blkcnt_t blk_offset;
    blkcnt_t nblk;
    logic last;
    logic fua;
    logic lr;
    granule_t granule;
    logic spans;
    logic atomic;
    logic multi;
    logic deac;
  } trk_piece_t;

  // Buckets of one piece, bucket0 below bucket1 when two are taken
  typedef struct packed {
    logic two;
    bucket_t bucket0;
    bucket_t bucket1;
  } trk_lock_t;

  // Per-tag record written when a piece leaves the tracker
  typedef struct packed {
    slot_t slot;
    ns_t home_ns;
    tenant_t tenant;
    piece_op_e op;
    blkcnt_t blk_offset;
    ns_t ns;
    lba_t slba;
    logic [NLB_W-1:0] nlb;
    logic fua;
    logic lr;
    trk_lock_t lock;
    logic atomic;
    logic multi;
    logic deac;
  } trk_tag_info_t;

  typedef struct packed {
    slot_t   slot;
    blkcnt_t count;
    logic    deleted;
  } trk_split_end_t;

  // Offset of the lowest failing block, and the Write's status of a fused pair
  typedef struct packed {
    slot_t   slot;
    blkcnt_t blk_offset;
    status_t status;
    status_t second_status;
    logic [RANGE_IDX_W-1:0] range;
  } trk_done_t;

  // Piece classes kept apart in a namespace without atomic boundaries
  typedef struct packed {
    ns_t  ns;
    logic atomic;
    logic multi;
  } trk_class_t;

  function automatic lock_mode_e lock_mode(input piece_op_e op);
    return ((op == POP_READ) || (op == POP_COMPARE) || (op == POP_VERIFY)) ? LOCK_SHARED :
        LOCK_EXCL;
  endfunction

  // Commands that raise the namespace barrier and run as one piece of zero bytes
  function automatic logic kind_is_space(input cmd_kind_e kind);
    return (kind == KIND_ZEROES) || (kind == KIND_UNCORR) || (kind == KIND_DSM);
  endfunction

  function automatic logic status_is_error(input status_t status);
    return status != STATUS_SUCCESS;
  endfunction

  // Media commands queued by the event unit
  localparam int unsigned TRK_GO_DEPTH = 16;
  localparam int unsigned TRK_GO_COUNT_W = $clog2(TRK_GO_DEPTH + 1);

  // Piece event as the event unit takes it: a lock grant, a staged Copy piece with its ranges, or a
  // data mover or media event
  typedef struct packed {
    logic grant;
    logic staged;
    logic [RANGE_IDX_W-1:0] fail_range;
    logic [RANGE_IDX_W-1:0] low_range;
    piece_evt_t evt;
  } trk_work_evt_t;

endpackage
