// Data mover shared types

package fxn_dmov_pkg;

  import fxn_pkg::*;

  // Widths sized for the full buffer, narrower builds use the low bits
  localparam int unsigned DMOV_VCHUNK_W = 10;
  localparam int unsigned DMOV_NCHUNK_W = 9;
  localparam int unsigned DMOV_NBLK_W = 11;

  // Host-in landing slots, and the most of them one tenant's granted pieces may take
  localparam int unsigned DMOV_LAND_SLOTS = 512;
  localparam int unsigned DMOV_LANDING_CAP = DMOV_LAND_SLOTS * 3 / 4;
  localparam int unsigned DMOV_CHARGE_W = 9;
  localparam int unsigned DMOV_SPAN_W = 20;

  typedef logic [DMOV_CHARGE_W-1:0] dmov_charge_t;

  // Host-in read tag: first slot, slot count and how the beats map to slots
  localparam int unsigned DMOV_SLOT_W = $clog2(DMOV_LAND_SLOTS);
  localparam int unsigned DMOV_MERGE_W = 3;

  typedef struct packed {
    logic [CTAG_W-DMOV_SLOT_W-DMOV_MERGE_W-3-1:0] spare;
    logic [DMOV_MERGE_W-1:0] count_less;
    logic side;
    logic stride_two;
    logic merged;
    logic [DMOV_SLOT_W-1:0] first;
  } dmov_read_tag_t;

  // Count the 4 KiB host pages that a run of bytes touches
  function automatic dmov_charge_t dmov_host_pages(logic [11:0] page_offset, bytes_t offset,
                                                   bytes_t length);
    logic [DMOV_SPAN_W-1:0] first;
    logic [DMOV_SPAN_W-1:0] last;
    first = DMOV_SPAN_W'(page_offset) + DMOV_SPAN_W'(offset[11:0]);
    last  = first + DMOV_SPAN_W'(length) - 1'b1;
    return (length == '0) ? '0 : DMOV_CHARGE_W'(last >> 12) + 1'b1;
  endfunction

  // Bound the segments of SGL bytes at one a 512-byte Data Block, plus a partial one
  function automatic dmov_charge_t dmov_sgl_segments(bytes_t length);
    logic [DMOV_SPAN_W-1:0] blocks;
    blocks = (DMOV_SPAN_W'(length) + DMOV_SPAN_W'(511)) >> 9;
    return (length == '0) ? '0 : DMOV_CHARGE_W'(blocks) + 1'b1;
  endfunction

  // Landing slots a host-data piece can take, charged at its grant. A CAW's Write region comes
  // from the second command, whose data pointer kind and page offsets are not kept, so it is
  // charged by the SGL rule, which is never below the PRP one.
  function automatic dmov_charge_t dmov_land_charge(
      piece_op_e op, logic data_sgl, logic meta_sgl, logic [11:0] data_page, logic [11:0] meta_page,
      logic has_meta, logic meta_side, bytes_t data_offset, bytes_t data_length,
      bytes_t meta_offset, bytes_t meta_length);
    dmov_charge_t data;
    dmov_charge_t meta;
    dmov_charge_t second;
    data = data_sgl ? dmov_sgl_segments(data_length) :
        dmov_host_pages(data_page, data_offset, data_length);
    if (!has_meta) begin
      meta = '0;
    end else if (meta_side) begin
      meta = DMOV_CHARGE_W'(1);
    end else if (meta_sgl) begin
      meta = dmov_sgl_segments(meta_length);
    end else begin
      meta = dmov_host_pages(meta_page, meta_offset, meta_length);
    end
    second = dmov_sgl_segments(data_length) + (has_meta ? dmov_sgl_segments(meta_length) : '0);
    case (op)
      POP_WRITE, POP_COMPARE, POP_LIST: return data + meta;
      POP_CAW: return data + meta + second;
      default: return '0;
    endcase
  endfunction

  // Buffer regions of a piece
  typedef enum logic [1:0] {
    REGION_HOST  = 2'd0,
    REGION_MEDIA = 2'd1,
    REGION_WRITE = 2'd2
  } dmov_region_e;

  // Region sizes in chunks, fixed at grant
  typedef struct packed {
    logic [DMOV_NCHUNK_W-1:0] host_chunks;
    logic [DMOV_NCHUNK_W-1:0] media_chunks;
  } dmov_layout_t;

  // Place the regions of each piece kind one after another from the piece's first chunk
  function automatic logic [DMOV_NCHUNK_W-1:0] dmov_region_first(
      piece_op_e op, dmov_layout_t layout, dmov_region_e region);
    logic [DMOV_NCHUNK_W-1:0] first;
    first = '0;
    if (region == REGION_MEDIA && (op == POP_COMPARE || op == POP_CAW)) begin
      first = layout.host_chunks;
    end else if (region == REGION_WRITE && op == POP_CAW) begin
      first = layout.host_chunks + layout.media_chunks;
    end
    return first;
  endfunction

  function automatic logic [DMOV_NCHUNK_W-1:0] dmov_piece_chunks(piece_op_e op,
                                                                 dmov_layout_t layout);
    logic [DMOV_NCHUNK_W-1:0] chunks;
    case (op)
      POP_WRITE, POP_LIST: chunks = layout.host_chunks;
      POP_COMPARE: chunks = layout.host_chunks + layout.media_chunks;
      POP_CAW: chunks = (layout.host_chunks << 1) + layout.media_chunks;
      default: chunks = layout.media_chunks;
    endcase
    return chunks;
  endfunction

  // First virtual line of a region
  function automatic logic [DMOV_VCHUNK_W+2:0] dmov_region_vline(
      logic [DMOV_VCHUNK_W-1:0] vbase, piece_op_e op, dmov_layout_t layout, dmov_region_e region);
    logic [DMOV_VCHUNK_W-1:0] vchunk;
    vchunk = vbase + DMOV_VCHUNK_W'(dmov_region_first(op, layout, region));
    return {vchunk, 3'b000};
  endfunction

  // Piece as granted, in arrival order per direction
  typedef struct packed {
    tag_t tag;
    slot_t slot;
    slot_t second_slot;
    tenant_t tenant;
    piece_op_e op;
    logic [DMOV_VCHUNK_W-1:0] vbase;
    logic [DMOV_NCHUNK_W-1:0] chunks;
    logic [DMOV_NCHUNK_W-1:0] data_chunks;
    dmov_layout_t layout;
    logic [DMOV_NBLK_W-1:0] blocks;
    logic lba_4k;
    logic [3:0] md8;
    logic extended;
    logic has_meta;
    logic meta_packed;
    logic meta_side;
  } dmov_piece_t;

  // Landed write piece, read back at write go
  typedef struct packed {
    logic [DMOV_VCHUNK_W-1:0] vbase;
    logic [DMOV_NCHUNK_W-1:0] chunks;
    logic [DMOV_NCHUNK_W-1:0] data_chunks;
    logic [5:0] data_offset;
    logic [5:0] meta_offset;
    logic [DMOV_NBLK_W-1:0] blocks;
    logic lba_4k;
    logic [3:0] md8;
    logic extended;
    logic has_meta;
    logic meta_packed;
    logic side_meta;
    tenant_t tenant;
    logic raw;
    logic zero;
  } dmov_landed_t;

  // Compare or CAW piece whose host regions have landed
  typedef struct packed {
    dmov_landed_t compare;
    logic [DMOV_VCHUNK_W-1:0] media_vbase;
    logic [DMOV_NCHUNK_W-1:0] media_chunks;
    logic caw;
  } dmov_cmp_landed_t;

  // Host list region, recorded when its last segment is taken
  typedef struct packed {
    logic [DMOV_VCHUNK_W-1:0] vbase;
    logic [DMOV_NCHUNK_W-1:0] chunks;
    logic [5:0] offset;
    tenant_t tenant;
    slot_t slot;
  } dmov_list_rec_t;

  // Chunk range handed back to the allocator
  typedef struct packed {
    logic [DMOV_VCHUNK_W-1:0] start;
    logic [DMOV_NCHUNK_W-1:0] count;
    tenant_t tenant;
  } dmov_free_t;

  // Range the Compare engine frees when it ends a piece, keeping the write region of a CAW that
  // goes on to the media
  function automatic dmov_free_t dmov_cmp_free(dmov_cmp_landed_t landed, logic keep_write);
    dmov_free_t range;
    range.start  = landed.compare.vbase;
    range.count  = landed.compare.chunks + landed.media_chunks;
    range.tenant = landed.compare.tenant;
    if (landed.caw && !keep_write) begin
      range.count = range.count + landed.compare.chunks;
    end
    return range;
  endfunction

  // Host segments of one piece, asked of the walker
  typedef struct packed {
    tag_t tag;
    slot_t slot;
    slot_t second_slot;
    logic is_write;
    logic has_meta;
    logic two_regions;
    logic lba_4k;
    logic [3:0] md8;
    bytes_t data_offset;
    bytes_t data_length;
    bytes_t meta_offset;
    bytes_t meta_length;
  } dmov_job_t;

  // Walker request in flight, which may serve a run of one-block pieces of one command
  localparam int unsigned DMOV_RUN_W = 3;
  localparam int unsigned DMOV_UNIT_W = 10;

  typedef struct packed {
    logic is_write;
    logic is_meta;
    logic second;
    logic region_end;
    logic final_seg;
    logic meta_follows;
    logic list_more;
    logic [DMOV_RUN_W-1:0] run_less;
    logic [DMOV_UNIT_W-1:0] unit;
  } dmov_route_t;

  // Host segment with its place in the piece
  typedef struct packed {
    seg_t seg;
    logic is_meta;
    logic second;
    logic region_end;
    logic final_seg;
    logic meta_follows;
  } dmov_seg_t;

  // Line register moves of the media write aligner
  typedef enum logic [1:0] {
    LOAD_NONE = 2'd0,
    LOAD_DATA = 2'd1,
    LOAD_META = 2'd2
  } dmov_load_e;

  typedef enum logic [1:0] {
    SOURCE_BUFFER = 2'd0,
    SOURCE_META_PREV = 2'd1,
    SOURCE_META_CUR = 2'd2
  } dmov_source_e;

  typedef struct packed {
    dmov_load_e load;
    dmov_source_e source;
    logic extract;
    logic meta_low_cur;
    logic meta_high_cur;
    logic [5:0] meta_shift;
    logic emit;
    logic data_low_cur;
    logic data_high_cur;
    logic [5:0] data_shift;
    logic lane_valid;
    logic [2:0] lane;
    logic side_valid;
    logic [META_W-1:0] side_meta;
    logic last;
    tag_t tag;
    logic free_valid;
    logic [DMOV_VCHUNK_W-1:0] free_start;
    logic [DMOV_NCHUNK_W-1:0] free_count;
    tenant_t tenant;
    logic raw;
    logic zero;
  } dmov_mstep_t;

  // Bytes handed to a host write builder. An end with pause set ends a turn, not the piece. A chunk
  // with drop set takes its bytes' segments without a host write.
  typedef struct packed {
    logic is_end;
    logic [HDATA_W-1:0] data;
    logic [6:0] length;
    slot_t slot;
    logic pause;
    logic drop;
  } dmov_chunk_t;

  // Bytes of one list of a piece, up to 64 KiB of data and 8 KiB of metadata
  localparam int unsigned DMOV_LIST_BYTES_W = 18;

  // A list's segments are in for a block when its ring holds the block's end, or its answer ended
  function automatic logic dmov_list_covers(logic [DMOV_LIST_BYTES_W-1:0] ring_bytes,
                                            logic [DMOV_LIST_BYTES_W-1:0] block_end,
                                            logic answer_open);
    return (block_end <= ring_bytes) || !answer_open;
  endfunction

  // Host write burst, or the end of a piece
  typedef struct packed {
    addr_t addr;
    logic [AXI_LEN_W-1:0] len;
    slot_t slot;
    logic has_burst;
    logic piece_end;
  } dmov_burst_t;

  // Host write line
  typedef struct packed {
    logic [HDATA_W-1:0] data;
    logic [HSTRB_W-1:0] strb;
  } dmov_hline_t;

endpackage
