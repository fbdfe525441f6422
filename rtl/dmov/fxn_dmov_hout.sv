// Host write path for read pieces

module fxn_dmov_hout
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter int unsigned SIDE_W = 8,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned LINE_AW = PCHUNK_W + 3
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // Read pieces and their segment summary
    input  logic                                piece_valid,
    output logic                                piece_ready,
    input  dmov_piece_t                         piece,
    input  logic                                summary_valid,
    output logic                                summary_ready,
    input  logic                                summary_err,
    input  status_t                             summary_status,
    // Turn of the piece, and its end
    input  logic        [      DMOV_NBLK_W-1:0] piece_start_block,
    input  logic                                piece_hold,
    input  logic                                piece_pending,
    input  logic                                piece_late,
    input  logic                                piece_stopped,
    input  logic                                others_waiting,
    // Summary of a piece taken before its answer ended
    input  logic                                late_valid,
    input  tag_t                                late_tag,
    input  logic                                late_err,
    input  status_t                             late_status,
    // Bytes of the newest answers in the segment rings, for a piece that streams
    input  logic        [DMOV_LIST_BYTES_W-1:0] stream_data_bytes,
    input  logic                                stream_data_open,
    input  logic        [DMOV_LIST_BYTES_W-1:0] stream_meta_bytes,
    input  logic                                stream_meta_open,
    input  logic                                stream_full,
    output logic                                turn_valid,
    output tenant_t                             turn_tenant,
    output logic                                turn_finished,
    output logic        [      DMOV_NBLK_W-1:0] turn_next_block,
    output logic                                turn_hold_next,
    output logic                                turn_stopped,
    output logic        [DMOV_LIST_BYTES_W-1:0] turn_need_data,
    output logic        [DMOV_LIST_BYTES_W-1:0] turn_need_meta,
    // Chunk map
    input  logic                                map_write_en,
    input  logic        [         VCHUNK_W-1:0] map_write_addr,
    input  logic        [         PCHUNK_W-1:0] map_write_data,
    input  logic        [         VCHUNK_W-1:0] map_tail,
    input  logic        [           VCHUNK_W:0] map_filled,
    // Landed media lines
    input  logic                                commit_valid,
    input  logic        [          LINE_AW-1:0] commit_line,
    input  logic        [           SIDE_W-1:0] commit_side,
    // Buffer read port
    output logic                                rd_valid,
    input  logic                                rd_ready,
    output logic        [          LINE_AW-1:0] rd_line,
    input  logic                                rd_data_valid,
    output logic                                rd_data_ready,
    input  logic        [          HDATA_W-1:0] rd_data,
    input  logic        [           META_W-1:0] rd_meta,
    // Builders
    output logic                                data_valid,
    input  logic                                data_ready,
    output dmov_chunk_t                         data_chunk,
    output logic                                meta_valid,
    input  logic                                meta_ready,
    output dmov_chunk_t                         meta_chunk,
    output logic                                done_valid,
    input  logic                                done_ready,
    output tag_t                                done_tag,
    output status_t                             done_status,
    output logic                                done_has_meta,
    // Chunks handed back
    output logic                                free_valid,
    input  logic                                free_ready,
    output logic        [    DMOV_VCHUNK_W-1:0] free_start,
    output logic        [    DMOV_NCHUNK_W-1:0] free_count,
    output tenant_t                             free_tenant
);

  localparam int unsigned NUM_CHUNK = CFG.buf_lines / CFG.chunk_lines;
  localparam int unsigned VLINE_W = VCHUNK_W + 3;
  localparam int unsigned TOKEN_DEPTH = 4;
  localparam int unsigned STEP_DEPTH = 8;

  typedef enum logic [1:0] {
    TOKEN_BLOCK,
    TOKEN_DRAIN,
    TOKEN_END,
    TOKEN_PAUSE
  } token_kind_e;

  typedef enum logic [1:0] {
    STEP_LINE,
    STEP_META,
    STEP_FREE,
    STEP_END
  } step_kind_e;

  // A drained block of a piece that streams still takes its segments
  typedef struct packed {
    token_kind_e kind;
    logic consume;
    logic [DMOV_NBLK_W-1:0] block;
    dmov_piece_t piece;
    status_t status;
  } token_t;

  typedef struct packed {
    step_kind_e kind;
    logic pause;
    logic drop;
    logic meta_lane_valid;
    logic [2:0] meta_lane;
    logic last_of_block;
    logic [3:0] md8;
    logic has_meta;
    slot_t slot;
    tag_t tag;
    status_t status;
    logic free_valid;
    logic [DMOV_VCHUNK_W-1:0] free_start;
    logic [DMOV_NCHUNK_W-1:0] free_count;
    tenant_t tenant;
  } step_t;

  typedef struct packed {
    logic [DMOV_VCHUNK_W-1:0] start;
    logic [DMOV_NCHUNK_W-1:0] count;
    tenant_t tenant;
  } free_entry_t;

  typedef enum logic [2:0] {
    GATE_IDLE,
    GATE_LOOK,
    GATE_CHECK,
    GATE_END,
    GATE_PAUSE
  } gate_state_e;

  // Landed blocks, marked on the chunk of their last line
  logic [NUM_CHUNK-1:0] chunk_done;
  logic [NUM_CHUNK-1:0] chunk_err;
  logic [ PCHUNK_W-1:0] commit_chunk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_done <= '0;
      chunk_err  <= '0;
    end else begin
      for (int chunk = 0; chunk < NUM_CHUNK; chunk++) begin
        if (map_write_en && map_write_data == PCHUNK_W'(chunk)) begin
          chunk_done[chunk] <= 1'b0;
          chunk_err[chunk]  <= 1'b0;
        end else if (commit_valid && commit_side[1] && commit_chunk == PCHUNK_W'(chunk)) begin
          chunk_done[chunk] <= 1'b1;
          chunk_err[chunk]  <= commit_side[0];
        end
      end
    end
  end

  assign commit_chunk = commit_line[LINE_AW-1:3];

  // Gate blocks in order as they land
  gate_state_e gate_state;
  dmov_piece_t gate_piece;
  status_t gate_status;
  logic gate_stopped;
  logic gate_hold;
  logic gate_pending;
  logic late_match;
  logic [DMOV_LIST_BYTES_W-1:0] gate_data_end;
  logic [DMOV_LIST_BYTES_W-1:0] gate_meta_end;
  logic [DMOV_LIST_BYTES_W-1:0] block_data_bytes;
  logic [DMOV_LIST_BYTES_W-1:0] block_meta_bytes;
  logic next_covered;
  logic [DMOV_LIST_BYTES_W-1:0] next_data_end;
  logic [DMOV_LIST_BYTES_W-1:0] next_meta_end;
  logic next_data_covered;
  logic next_meta_covered;
  logic starve_pause;
  logic [DMOV_NBLK_W-1:0] gate_block;
  logic [DMOV_NBLK_W-1:0] gate_next_block;
  logic gate_last;
  logic gate_pause;
  logic [VLINE_W-1:0] gate_vline;
  logic [VCHUNK_W-1:0] gate_distance;
  logic gate_filled;
  logic gate_lookup;
  logic [PCHUNK_W-1:0] gate_chunk;
  logic gate_landed;
  logic token_valid;
  logic token_ready;
  token_t token_in;
  token_t token;
  logic token_head_valid;
  logic token_pop;
  logic [$clog2(TOKEN_DEPTH+1)-1:0] token_count;

  assign gate_vline = {gate_piece.vbase[VCHUNK_W-1:0], 3'b0} +
      (gate_piece.lba_4k ? VLINE_W'({gate_block, 6'd63}) : VLINE_W'({gate_block, 3'd7}));
  assign gate_distance = gate_vline[VLINE_W-1:3] - map_tail;
  assign gate_filled = {1'b0, gate_distance} < map_filled;
  assign gate_lookup = (gate_state == GATE_LOOK) && gate_filled;
  assign gate_landed = chunk_done[gate_chunk];

  // Take the summary of a piece whose answer was still being written when its turn was picked
  assign late_match = gate_pending && (gate_state != GATE_IDLE) && late_valid &&
      (late_tag == gate_piece.tag);

  // Follow the end of the current block in each list, so that a piece whose answer is still being
  // written ends its turn before a block whose segments are not in. A block whose segments don't
  // fit goes on once a ring is full, and its builder takes them as the walker writes them.
  assign block_data_bytes = (gate_piece.lba_4k ? DMOV_LIST_BYTES_W'(4096) : DMOV_LIST_BYTES_W'(512)) +
      (gate_piece.extended ? DMOV_LIST_BYTES_W'({gate_piece.md8, 3'b000}) : '0);
  assign block_meta_bytes = DMOV_LIST_BYTES_W'({gate_piece.md8, 3'b000});

  assign next_data_end = gate_data_end + block_data_bytes;
  assign next_meta_end = gate_meta_end + block_meta_bytes;
  assign next_data_covered = dmov_list_covers(stream_data_bytes, next_data_end, stream_data_open);
  assign next_meta_covered = !gate_piece.has_meta || dmov_list_covers(
      stream_meta_bytes, next_meta_end, stream_meta_open
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_covered <= 1'b1;
    end else begin
      next_covered <= !gate_pending || stream_full || (next_data_covered && next_meta_covered);
    end
  end

  assign starve_pause = gate_pending && !next_covered;

  // End a held piece's turn after each 4 KiB when another tenant waits, unless it has stopped
  assign gate_next_block = gate_block + 1'b1;
  assign gate_last = (gate_next_block == gate_piece.blocks);
  assign gate_pause = gate_hold && others_waiting && !gate_stopped && !chunk_err[gate_chunk] &&
      (gate_piece.lba_4k || (gate_next_block[2:0] == 3'd0));
  assign piece_ready = (gate_state == GATE_IDLE) && piece_valid && summary_valid;
  assign summary_ready = piece_ready;

  fxn_lib_ram_1r1w #(
      .DEPTH(2 ** VCHUNK_W),
      .WIDTH(PCHUNK_W)
  ) u_gate_map (
      .clk(clk),
      .write_en(map_write_en),
      .write_addr(map_write_addr),
      .write_data(map_write_data),
      .read_en(gate_lookup),
      .read_addr(gate_vline[VLINE_W-1:3]),
      .read_data(gate_chunk)
  );

  always_comb begin
    token_valid = 1'b0;
    token_in.piece = gate_piece;
    token_in.status = gate_status;
    token_in.block = gate_block;
    token_in.kind = TOKEN_BLOCK;
    token_in.consume = gate_pending;
    if (gate_state == GATE_CHECK && gate_landed) begin
      token_valid   = 1'b1;
      token_in.kind = (gate_stopped || chunk_err[gate_chunk]) ? TOKEN_DRAIN : TOKEN_BLOCK;
    end else if (gate_state == GATE_END && !gate_pending) begin
      token_valid   = 1'b1;
      token_in.kind = TOKEN_END;
    end else if (gate_state == GATE_PAUSE) begin
      token_valid   = 1'b1;
      token_in.kind = TOKEN_PAUSE;
    end
  end

  // Report a held piece's turn as its end token goes out
  assign turn_valid = token_valid && token_ready &&
      ((gate_state == GATE_PAUSE) || (gate_state == GATE_END && gate_hold));
  assign turn_tenant = gate_piece.tenant;
  assign turn_finished = (gate_state == GATE_END);
  assign turn_next_block = gate_block;
  assign turn_hold_next = gate_pending || (gate_piece.lba_4k ?
      ((gate_piece.blocks - gate_block) > DMOV_NBLK_W'(1)) :
      ((gate_piece.blocks - gate_block) > DMOV_NBLK_W'(8)));
  assign turn_stopped = gate_stopped;
  assign turn_need_data = gate_data_end;
  assign turn_need_meta = gate_meta_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_state   <= GATE_IDLE;
      gate_stopped <= 1'b0;
      gate_pending <= 1'b0;
    end else begin
      if (late_match) begin
        gate_pending <= 1'b0;
        if (late_err) begin
          gate_stopped <= 1'b1;
        end
      end
      case (gate_state)
        GATE_IDLE: begin
          if (piece_ready) begin
            gate_state   <= GATE_LOOK;
            gate_stopped <= summary_err || piece_stopped;
            gate_pending <= piece_pending;
          end
        end
        GATE_LOOK: begin
          if (gate_filled) begin
            gate_state <= GATE_CHECK;
          end
        end
        GATE_CHECK: begin
          if (token_valid && token_ready) begin
            if (chunk_err[gate_chunk]) begin
              gate_stopped <= 1'b1;
            end
            if (gate_last) begin
              gate_state <= GATE_END;
            end else if (gate_pause || starve_pause) begin
              gate_state <= GATE_PAUSE;
            end else begin
              gate_state <= GATE_LOOK;
            end
          end
        end
        default: begin
          if (token_valid && token_ready) begin
            gate_state <= GATE_IDLE;
          end
        end
      endcase
    end
  end

  // A turn starts at the end of its first block, counted in bytes of the piece
  logic [  DMOV_NBLK_W:0] start_blocks;
  logic [DMOV_NBLK_W+3:0] start_meta;

  assign start_blocks = {1'b0, piece_start_block} + 1'b1;
  assign start_meta   = start_blocks * piece.md8;

  always_ff @(posedge clk) begin
    if (piece_ready) begin
      gate_piece <= piece;
      gate_status <= summary_err ? summary_status : STATUS_SUCCESS;
      gate_block <= piece_start_block;
      gate_hold <= piece_hold;
      gate_data_end <= (piece.lba_4k ? (DMOV_LIST_BYTES_W'(start_blocks) << 12) :
                                       (DMOV_LIST_BYTES_W'(start_blocks) << 9)) +
          (piece.extended ? (DMOV_LIST_BYTES_W'(start_meta) << 3) : '0);
      gate_meta_end <= DMOV_LIST_BYTES_W'(start_meta) << 3;
    end else if (gate_state == GATE_CHECK && token_valid && token_ready) begin
      gate_block <= gate_block + 1'b1;
      gate_data_end <= gate_data_end + block_data_bytes;
      gate_meta_end <= gate_meta_end + block_meta_bytes;
    end
    if (late_match && late_err) begin
      gate_status <= late_status;
    end
  end

  fxn_lib_fifo #(
      .T(token_t),
      .DEPTH(TOKEN_DEPTH)
  ) u_tokens (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(token_valid),
      .in_ready(token_ready),
      .in_data(token_in),
      .out_valid(token_head_valid),
      .out_ready(token_pop),
      .out_data(token),
      .count(token_count)
  );

  // Issue the lines of each block
  logic [5:0] issue_line;
  logic issue_meta;
  logic [5:0] last_line;
  logic step_valid;
  logic step_in_ready;
  logic read_in_ready;
  logic step_reads;
  logic issue;
  step_t step_in;
  step_t step;
  logic step_head_valid;
  logic step_pop;
  logic [$clog2(STEP_DEPTH+1)-1:0] step_count;
  logic [VLINE_W-1:0] read_vline;
  logic [VCHUNK_W-1:0] block_vchunk;

  assign last_line = token.piece.lba_4k ? 6'd63 : 6'd7;
  assign read_vline = {token.piece.vbase[VCHUNK_W-1:0], 3'b0} +
      (token.piece.lba_4k ? VLINE_W'({token.block, 6'b0}) : VLINE_W'({token.block, 3'b0})) +
      VLINE_W'(issue_line);
  assign block_vchunk = token.piece.vbase[VCHUNK_W-1:0] +
      (token.piece.lba_4k ? VCHUNK_W'({token.block, 3'b0}) : VCHUNK_W'(token.block));

  always_comb begin
    step_in = '0;
    step_in.meta_lane_valid = (7'(issue_line) + 7'(token.piece.md8)) > 7'(last_line);
    step_in.meta_lane = issue_line[2:0] + token.piece.md8[2:0];
    step_in.md8 = token.piece.md8;
    step_in.has_meta = token.piece.has_meta;
    step_in.slot = token.piece.slot;
    step_in.tag = token.piece.tag;
    step_in.status = token.status;
    step_in.tenant = token.piece.tenant;
    step_in.free_start = DMOV_VCHUNK_W'(block_vchunk);
    step_in.free_count = token.piece.lba_4k ? DMOV_NCHUNK_W'(8) : DMOV_NCHUNK_W'(1);
    step_valid = token_head_valid;
    step_reads = 1'b0;
    case (token.kind)
      TOKEN_BLOCK: begin
        if (issue_meta) begin
          step_in.kind = STEP_META;
        end else begin
          step_in.kind = STEP_LINE;
          step_in.last_of_block = (issue_line == last_line);
          step_in.free_valid = (issue_line == last_line);
          step_reads = 1'b1;
        end
      end
      TOKEN_DRAIN: begin
        // Walk the lines of a drained block of a streaming piece unread, to take its segments
        if (!token.consume) begin
          step_in.kind = STEP_FREE;
          step_in.free_valid = 1'b1;
        end else if (issue_meta) begin
          step_in.kind = STEP_META;
          step_in.drop = 1'b1;
        end else begin
          step_in.kind = STEP_LINE;
          step_in.drop = 1'b1;
          step_in.last_of_block = (issue_line == last_line);
          step_in.free_valid = (issue_line == last_line);
        end
      end
      TOKEN_PAUSE: begin
        step_in.kind  = STEP_END;
        step_in.pause = 1'b1;
      end
      default: begin
        step_in.kind = STEP_END;
      end
    endcase
  end

  logic token_lines;

  assign token_lines = (token.kind == TOKEN_BLOCK) || (token.kind == TOKEN_DRAIN && token.consume);
  assign issue = step_valid && step_in_ready && (!step_reads || read_in_ready);
  assign token_pop = issue && (!token_lines || issue_meta ||
      ((issue_line == last_line) && !(token.piece.extended && token.piece.md8 != '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_line <= '0;
      issue_meta <= 1'b0;
    end else if (issue && token_lines) begin
      if (token_pop) begin
        issue_line <= '0;
        issue_meta <= 1'b0;
      end else if (issue_line == last_line) begin
        issue_meta <= 1'b1;
      end else begin
        issue_line <= issue_line + 1'b1;
      end
    end
  end

  logic unused_read_payload;

  fxn_dmov_xlate #(
      .T(logic),
      .PCHUNK_W(PCHUNK_W)
  ) u_xlate (
      .clk(clk),
      .rst_n(rst_n),
      .map_write_en(map_write_en),
      .map_write_addr(map_write_addr),
      .map_write_data(map_write_data),
      .map_tail(map_tail),
      .map_filled(map_filled),
      .in_valid(step_valid && step_in_ready && step_reads),
      .in_ready(read_in_ready),
      .in_vline(read_vline),
      .in_data(1'b0),
      .out_valid(rd_valid),
      .out_ready(rd_ready),
      .out_line(rd_line),
      .out_data(unused_read_payload)
  );

  fxn_lib_fifo #(
      .T(step_t),
      .DEPTH(STEP_DEPTH)
  ) u_steps (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(step_in_ready),
      .in_data(step_in),
      .out_valid(step_head_valid),
      .out_ready(step_pop),
      .out_data(step),
      .count(step_count)
  );

  // Interleave or pack the metadata on the way out
  logic [HDATA_W-1:0] meta_lanes;
  logic [HDATA_W-1:0] meta_now;
  logic [6:0] meta_bytes;
  logic need_data;
  logic need_meta;
  logic need_done;
  logic need_read;
  logic free_in_ready;
  logic fire;
  free_entry_t free_in;
  free_entry_t free_out;
  logic [1:0] free_fifo_count;

  assign meta_bytes = {step.md8, 3'b000};

  always_comb begin
    meta_now = meta_lanes;
    if (step.kind == STEP_LINE && step.meta_lane_valid) begin
      meta_now[{step.meta_lane, 6'b0}+:META_W] = rd_meta;
    end
  end

  always_comb begin
    need_read = (step.kind == STEP_LINE) && !step.drop;
    need_data = (step.kind == STEP_LINE) || (step.kind == STEP_META) || (step.kind == STEP_END);
    need_meta = step.has_meta && ((step.kind == STEP_LINE && step.last_of_block) ||
                                  (step.kind == STEP_END));
    need_done = (step.kind == STEP_END) && !step.pause;
  end

  assign fire = step_head_valid && (!need_read || rd_data_valid) && (!need_data || data_ready) &&
      (!need_meta || meta_ready) && (!need_done || done_ready) &&
      (!step.free_valid || free_in_ready);
  assign step_pop = fire;
  assign rd_data_ready = fire && need_read;

  always_ff @(posedge clk) begin
    if (fire && step.kind == STEP_LINE) begin
      meta_lanes <= meta_now;
    end
  end

  assign data_valid = fire && need_data;
  assign data_chunk.is_end = (step.kind == STEP_END);
  assign data_chunk.data = (step.kind == STEP_META) ? meta_lanes : rd_data;
  assign data_chunk.length = (step.kind == STEP_META) ? meta_bytes : 7'd64;
  assign data_chunk.slot = step.slot;
  assign data_chunk.pause = step.pause;
  assign data_chunk.drop = step.drop;

  assign meta_valid = fire && need_meta;
  assign meta_chunk.is_end = (step.kind == STEP_END);
  assign meta_chunk.data = meta_now;
  assign meta_chunk.length = meta_bytes;
  assign meta_chunk.slot = step.slot;
  assign meta_chunk.pause = step.pause;
  assign meta_chunk.drop = step.drop;

  assign done_valid = fire && need_done;
  assign done_tag = step.tag;
  assign done_status = step.status;
  assign done_has_meta = step.has_meta;

  assign free_in.start = step.free_start;
  assign free_in.count = step.free_count;
  assign free_in.tenant = step.tenant;

  fxn_lib_fifo #(
      .T(free_entry_t),
      .DEPTH(2)
  ) u_free_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fire && step.free_valid),
      .in_ready(free_in_ready),
      .in_data(free_in),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data(free_out),
      .count(free_fifo_count)
  );

  assign free_start  = free_out.start;
  assign free_count  = free_out.count;
  assign free_tenant = free_out.tenant;

  logic unused_status;
  assign unused_status = ^{commit_line[2:0], commit_side, gate_vline[2:0], token_count, step_count, free_fifo_count};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_ready |-> rd_data_valid)
  else $error("fxn_dmov_hout: read result taken without data");
  assert property (@(posedge clk) disable iff (!rst_n) piece_ready |-> piece.blocks != '0)
  else $error("fxn_dmov_hout: read piece without blocks");
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_ready |-> piece_start_block < piece.blocks)
  else $error("fxn_dmov_hout: turn starts past the piece");
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_ready && piece_start_block != '0 |-> !summary_err || piece_late)
  else $error("fxn_dmov_hout: failed piece resumed");
  assert property (@(posedge clk) disable iff (!rst_n) piece_ready && piece_pending |-> !summary_err)
  else $error("fxn_dmov_hout: failure on a piece whose summary is pending");
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && commit_side[1] |-> !chunk_done[commit_chunk])
  else $error("fxn_dmov_hout: block landed twice on one chunk");
`endif

endmodule
