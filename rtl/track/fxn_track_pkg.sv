// Tracker internal types

package fxn_track_pkg;
  import fxn_pkg::*;

  // Blocks left to the next granule edge are clamped here, above any command length
  localparam int unsigned EDGE_W = BLKCNT_W;
  localparam logic [EDGE_W-1:0] EDGE_FAR = '1;

  // Pieces hold at most 64 KiB of block data
  localparam logic [BLKCNT_W-1:0] CAP_512 = BLKCNT_W'(128);
  localparam logic [BLKCNT_W-1:0] CAP_4K = BLKCNT_W'(16);

  typedef enum logic [2:0] {
    KIND_NONE = 3'd0,
    KIND_READ = 3'd1,
    KIND_WRITE = 3'd2,
    KIND_FLUSH = 3'd3,
    KIND_FLUSH_ALL = 3'd4
  } cmd_kind_e;

  // Per-slot fields kept from the context broadcast
  typedef struct packed {
    cmd_kind_e kind;
    lba_t slba;
    logic [NLB_W-1:0] nlb;
    logic fua;
    logic lr;
    tenant_t tenant;
  } trk_ctx_t;

  // Command handed to the splitter when its namespace turn starts
  typedef struct packed {
    slot_t slot;
    cmd_kind_e kind;
    lba_t slba;
    blkcnt_t blocks;
    logic [EDGE_W-1:0] to_edge;
    logic [4:0] granule_shift;
    logic lba_4k;
    tenant_t tenant;
    logic fua;
    logic lr;
  } trk_load_t;

  // Piece leaving the splitter
  typedef struct packed {
    tag_t tag;
    slot_t slot;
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
  } trk_piece_t;

  // Per-tag record written when a piece leaves the tracker
  typedef struct packed {
    slot_t slot;
    ns_t home_ns;
    piece_op_e op;
    blkcnt_t blk_offset;
    ns_t ns;
    lba_t slba;
    logic [NLB_W-1:0] nlb;
    logic fua;
    logic lr;
  } trk_tag_info_t;

  typedef struct packed {
    slot_t   slot;
    blkcnt_t count;
  } trk_split_end_t;

  typedef struct packed {
    slot_t   slot;
    blkcnt_t blk_offset;
    status_t status;
  } trk_done_t;

  function automatic logic status_is_error(input status_t status);
    return status != STATUS_SUCCESS;
  endfunction

endpackage
