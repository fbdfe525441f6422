// Data mover credit and chunk allocation

module fxn_dmov_alloc
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned NCHUNK_W = 9,
    localparam int unsigned NUM_FREE_SRC = 3
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  ns_cfg_t                                      ns_cfg           [    CFG.num_ns],
    input  tenant_cfg_t                                  tenant_cfg       [CFG.num_tenant],
    // Pieces from the tracker
    input  logic                                         piece_valid,
    output logic                                         piece_ready,
    input  piece_t                                       piece,
    input  logic                                         sink_ready,
    // Granted piece
    output logic                                         grant_valid,
    output logic        [    VCHUNK_W-1:0]               grant_vbase,
    output logic        [    NCHUNK_W-1:0]               grant_chunks,
    output logic        [    NCHUNK_W-1:0]               grant_data_chunks,
    output logic                                         grant_is_write,
    output logic                                         grant_lba_4k,
    output logic        [             3:0]               grant_md8,
    output logic                                         grant_extended,
    output logic                                         grant_has_meta,
    output logic                                         grant_meta_packed,
    output bytes_t                                       grant_data_offset,
    output bytes_t                                       grant_data_length,
    output bytes_t                                       grant_meta_offset,
    output bytes_t                                       grant_meta_length,
    // Chunk ranges handed back
    input  logic        [NUM_FREE_SRC-1:0]               free_valid,
    output logic        [NUM_FREE_SRC-1:0]               free_ready,
    input  logic        [NUM_FREE_SRC-1:0][VCHUNK_W-1:0] free_start,
    input  logic        [NUM_FREE_SRC-1:0][NCHUNK_W-1:0] free_count,
    input  logic        [NUM_FREE_SRC-1:0][TENANT_W-1:0] free_tenant,
    // Chunk map updates
    output logic                                         map_write_en,
    output logic        [    VCHUNK_W-1:0]               map_write_addr,
    output logic        [    PCHUNK_W-1:0]               map_write_data,
    output logic        [    VCHUNK_W-1:0]               map_tail,
    output logic        [      VCHUNK_W:0]               map_filled
);

  localparam int unsigned NUM_CHUNK = CFG.buf_lines / CFG.chunk_lines;
  localparam int unsigned NUM_VCHUNK = 2 * NUM_CHUNK;
  localparam int unsigned NBLK_W = 11;
  localparam int unsigned LINES_W = 18;
  localparam int unsigned SRC_W = $clog2(NUM_FREE_SRC);
  localparam int unsigned NS_AW = (CFG.num_ns > 1) ? $clog2(CFG.num_ns) : 1;
  localparam int unsigned TENANT_AW = (CFG.num_tenant > 1) ? $clog2(CFG.num_tenant) : 1;

  typedef enum logic [2:0] {
    INTAKE_IDLE,
    INTAKE_SIZE,
    INTAKE_SUM,
    INTAKE_CHECK,
    INTAKE_OFFER
  } intake_state_e;

  intake_state_e intake_state;
  logic lba_4k;
  logic [3:0] md8;
  logic extended;
  logic has_meta;
  logic is_write;
  logic meta_packed;
  logic [NBLK_W-1:0] blocks;
  logic [CHUNK_W:0] credit_cap;
  logic [14:0] md_product;
  logic [20:0] offset_product;
  logic [LINES_W-1:0] block_lines;
  logic [LINES_W-1:0] data_chunks;
  logic [LINES_W-1:0] meta_chunks;
  logic [LINES_W-1:0] need;
  logic offer_ok;
  logic grant;

  logic [PCHUNK_W:0] free_total;
  logic [VCHUNK_W:0] vring_head;
  logic [VCHUNK_W:0] vring_tail;
  logic [VCHUNK_W:0] fill_ptr;
  logic [NUM_VCHUNK-1:0] vchunk_released;
  logic [PCHUNK_W:0] tenant_used[CFG.num_tenant];
  logic [PCHUNK_W:0] used_now;

  logic [PCHUNK_W:0] fresh_count;
  logic fill;
  logic fill_from_list;
  logic list_valid;
  logic [PCHUNK_W-1:0] list_chunk;
  logic list_in_ready;

  logic [NUM_FREE_SRC-1:0] free_grant;
  logic [SRC_W-1:0] free_grant_index;
  logic free_grant_valid;
  logic release_busy;
  logic [VCHUNK_W-1:0] release_next;
  logic [NCHUNK_W-1:0] release_left;
  logic [TENANT_W-1:0] release_tenant;
  logic release_read;
  logic release_push;
  logic [VCHUNK_W-1:0] release_vchunk;
  logic [TENANT_W-1:0] release_push_tenant;
  logic [PCHUNK_W-1:0] release_chunk;

  // Size the piece while its payload is held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_state <= INTAKE_IDLE;
      offer_ok <= 1'b0;
    end else begin
      case (intake_state)
        INTAKE_IDLE: begin
          if (piece_valid) begin
            intake_state <= INTAKE_SIZE;
          end
        end
        INTAKE_SIZE: intake_state <= INTAKE_SUM;
        INTAKE_SUM: intake_state <= INTAKE_CHECK;
        INTAKE_CHECK: intake_state <= INTAKE_OFFER;
        INTAKE_OFFER: begin
          if (grant) begin
            intake_state <= INTAKE_IDLE;
          end
        end
        default: intake_state <= INTAKE_IDLE;
      endcase
      offer_ok <= (intake_state == INTAKE_OFFER) && !grant &&
          (need <= LINES_W'(free_total)) &&
          (need <= LINES_W'(NUM_VCHUNK) - LINES_W'(vring_head - vring_tail)) &&
          ((used_now == '0) || (LINES_W'(used_now) + need <= LINES_W'(credit_cap))) &&
          sink_ready;
    end
  end

  assign used_now = tenant_used[piece.tenant[TENANT_AW-1:0]];

  always_ff @(posedge clk) begin
    case (intake_state)
      INTAKE_IDLE: begin
        lba_4k <= ns_cfg[piece.ns[NS_AW-1:0]].lba_4k;
        md8 <= ns_cfg[piece.ns[NS_AW-1:0]].md_bytes[6:3];
        extended <= ns_cfg[piece.ns[NS_AW-1:0]].extended;
        has_meta <= !ns_cfg[piece.ns[NS_AW-1:0]].extended && (ns_cfg[piece.ns[NS_AW-1:0]].md_bytes[6:3] != '0);
        is_write <= (piece.op == POP_WRITE);
        blocks <= piece.nblk[NBLK_W-1:0];
        credit_cap <= tenant_cfg[piece.tenant[TENANT_AW-1:0]].credit_cap;
      end
      INTAKE_SIZE: begin
        md_product <= blocks * md8;
        offset_product <= piece.blk_offset * md8;
        block_lines <= lba_4k ? (LINES_W'(blocks) << 6) : (LINES_W'(blocks) << 3);
      end
      INTAKE_SUM: begin
        // Landing room for host alignment takes one spare line per area
        meta_packed <= is_write && has_meta && (blocks == NBLK_W'(1));
        if (is_write && has_meta && blocks == NBLK_W'(1)) begin
          // Land the metadata of a one-block write right after its data, in the same chunks
          data_chunks <= (block_lines + ((LINES_W'(md_product) + LINES_W'(7)) >> 3) + LINES_W'(2) +
                          LINES_W'(7)) >> 3;
          meta_chunks <= '0;
        end else if (is_write) begin
          data_chunks <= (block_lines + (extended ? ((LINES_W'(md_product) + LINES_W'(7)) >> 3) : '0) +
                          LINES_W'(1) + LINES_W'(7)) >> 3;
          meta_chunks <= has_meta ? (((LINES_W'(md_product) + LINES_W'(7)) >> 3) + LINES_W'(8)) >> 3 : '0;
        end else begin
          data_chunks <= block_lines >> 3;
          meta_chunks <= '0;
        end
        grant_data_offset <= (lba_4k ? (bytes_t'(piece.blk_offset) << 12) :
                                       (bytes_t'(piece.blk_offset) << 9)) +
            (extended ? (bytes_t'(offset_product) << 3) : '0);
        grant_data_length <= (lba_4k ? (bytes_t'(blocks) << 12) : (bytes_t'(blocks) << 9)) +
            (extended ? (bytes_t'(md_product) << 3) : '0);
        grant_meta_offset <= bytes_t'(offset_product) << 3;
        grant_meta_length <= bytes_t'(md_product) << 3;
      end
      INTAKE_CHECK: begin
        need <= data_chunks + meta_chunks;
      end
      default: ;
    endcase
  end

  assign piece_ready = (intake_state == INTAKE_OFFER) && offer_ok;
  assign grant = piece_valid && piece_ready;
  assign grant_valid = grant;
  assign grant_vbase = vring_head[VCHUNK_W-1:0];
  assign grant_chunks = NCHUNK_W'(need);
  assign grant_data_chunks = NCHUNK_W'(data_chunks);
  assign grant_is_write = is_write;
  assign grant_lba_4k = lba_4k;
  assign grant_md8 = md8;
  assign grant_extended = extended;
  assign grant_has_meta = has_meta;
  assign grant_meta_packed = meta_packed;

  // Pick a range to release
  fxn_lib_rr_arb #(
      .N(NUM_FREE_SRC)
  ) u_free_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(free_valid & {NUM_FREE_SRC{!release_busy}}),
      .advance(1'b1),
      .grant(free_grant),
      .grant_index(free_grant_index),
      .grant_valid(free_grant_valid)
  );

  assign free_ready   = free_grant;

  // Walk the range one chunk a cycle
  assign release_read = release_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_busy <= 1'b0;
      release_push <= 1'b0;
    end else begin
      release_push <= release_read;
      if (free_grant_valid) begin
        release_busy <= (free_count[free_grant_index] != '0);
      end else if (release_busy && release_left == NCHUNK_W'(1)) begin
        release_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (free_grant_valid) begin
      release_next   <= free_start[free_grant_index];
      release_left   <= free_count[free_grant_index];
      release_tenant <= free_tenant[free_grant_index];
    end else if (release_busy) begin
      release_next <= release_next + 1'b1;
      release_left <= release_left - 1'b1;
    end
    if (release_read) begin
      release_vchunk <= release_next;
      release_push_tenant <= release_tenant;
    end
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_VCHUNK),
      .WIDTH(PCHUNK_W)
  ) u_release_map (
      .clk(clk),
      .write_en(map_write_en),
      .write_addr(map_write_addr),
      .write_data(map_write_data),
      .read_en(release_read),
      .read_addr(release_next),
      .read_data(release_chunk)
  );

  // Free list, fresh chunks first
  fxn_dmov_qram #(
      .T(logic [PCHUNK_W-1:0]),
      .DEPTH(NUM_CHUNK)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(release_push),
      .in_ready(list_in_ready),
      .in_data(release_chunk),
      .out_valid(list_valid),
      .out_ready(fill_from_list),
      .out_data(list_chunk)
  );

  // Fill the map behind the ring head
  assign fill = (fill_ptr != vring_head) && ((fresh_count != (PCHUNK_W + 1)'(NUM_CHUNK)) || list_valid);
  assign fill_from_list = fill && (fresh_count == (PCHUNK_W + 1)'(NUM_CHUNK));
  assign map_write_en = fill;
  assign map_write_addr = fill_ptr[VCHUNK_W-1:0];
  assign map_write_data = fill_from_list ? list_chunk : fresh_count[PCHUNK_W-1:0];
  assign map_tail = vring_tail[VCHUNK_W-1:0];
  assign map_filled = fill_ptr - vring_tail;

  // Counters and ring pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_total <= (PCHUNK_W + 1)'(NUM_CHUNK);
      vring_head <= '0;
      vring_tail <= '0;
      fill_ptr <= '0;
      fresh_count <= '0;
      vchunk_released <= '0;
      for (int tenant = 0; tenant < CFG.num_tenant; tenant++) begin
        tenant_used[tenant] <= '0;
      end
    end else begin
      free_total <= free_total - (grant ? (PCHUNK_W + 1)'(need) : '0) + (PCHUNK_W + 1)'(release_push);
      if (grant) begin
        vring_head <= vring_head + (VCHUNK_W + 1)'(need);
      end
      if (fill) begin
        fill_ptr <= fill_ptr + 1'b1;
        if (!fill_from_list) begin
          fresh_count <= fresh_count + 1'b1;
        end
      end
      for (int tenant = 0; tenant < CFG.num_tenant; tenant++) begin
        tenant_used[tenant] <= tenant_used[tenant] +
            ((grant && piece.tenant == TENANT_W'(tenant)) ? (PCHUNK_W + 1)'(need) : '0) -
            ((release_push && release_push_tenant == TENANT_W'(tenant)) ? (PCHUNK_W + 1)'(1) : '0);
      end
      if (vring_tail != fill_ptr && vchunk_released[vring_tail[VCHUNK_W-1:0]]) begin
        vring_tail <= vring_tail + 1'b1;
      end
      for (int vchunk = 0; vchunk < NUM_VCHUNK; vchunk++) begin
        if (release_push && release_vchunk == VCHUNK_W'(vchunk)) begin
          vchunk_released[vchunk] <= 1'b1;
        end else if (vring_tail != fill_ptr && vring_tail[VCHUNK_W-1:0] == VCHUNK_W'(vchunk)) begin
          vchunk_released[vchunk] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) release_push |-> list_in_ready)
  else $error("fxn_dmov_alloc: free list overflow");
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> need <= LINES_W'(2 ** NCHUNK_W - 1))
  else $error("fxn_dmov_alloc: piece larger than a chunk map allows");
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> (piece.op == POP_READ || piece.op == POP_WRITE))
  else $error("fxn_dmov_alloc: piece op is neither read nor write");
  assert property (@(posedge clk) disable iff (!rst_n) piece_valid && !piece_ready |=> $stable(
      piece
  ))
  else $error("fxn_dmov_alloc: piece changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) free_total <= (PCHUNK_W + 1)'(NUM_CHUNK))
  else $error("fxn_dmov_alloc: more free chunks than exist");
  assert property (@(posedge clk) disable iff (!rst_n) (vring_head - vring_tail) <= (VCHUNK_W + 1)'(NUM_VCHUNK))
  else $error("fxn_dmov_alloc: chunk ring overrun");
`endif

endmodule
