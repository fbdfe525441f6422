// Host list reader

module fxn_dmov_list
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned VLINE_W = VCHUNK_W + 3,
    localparam int unsigned LINE_AW = PCHUNK_W + 3,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Landing records and notices from host-in
    input  logic                              record_en,
    input  logic           [      TAG_AW-1:0] record_tag,
    input  dmov_list_rec_t                    record,
    output logic                              landed_room,
    input  logic                              landed_en,
    input  logic           [      TAG_AW-1:0] landed_tag,
    input  status_t                           landed_status,
    // Chunk map
    input  logic                              map_write_en,
    input  logic           [    VCHUNK_W-1:0] map_write_addr,
    input  logic           [    PCHUNK_W-1:0] map_write_data,
    input  logic           [    VCHUNK_W-1:0] map_tail,
    input  logic           [      VCHUNK_W:0] map_filled,
    // Engine side
    output logic                              list_landed_valid,
    input  logic                              list_landed_ready,
    output list_landed_t                      list_landed,
    input  logic                              list_req_valid,
    output logic                              list_req_ready,
    input  list_req_t                         list_req,
    output logic                              list_data_valid,
    input  logic                              list_data_ready,
    output logic           [     HDATA_W-1:0] list_data,
    // Buffer read port
    output logic                              rd_valid,
    input  logic                              rd_ready,
    output logic           [     LINE_AW-1:0] rd_line,
    input  logic                              rd_data_valid,
    output logic                              rd_data_ready,
    input  logic           [     HDATA_W-1:0] rd_data,
    // Freed lists and their end events
    output logic                              free_valid,
    input  logic                              free_ready,
    output logic           [    VCHUNK_W-1:0] free_start,
    output logic           [DMOV_NCHUNK_W-1:0] free_count,
    output logic           [    TENANT_W-1:0] free_tenant,
    // Lists kept past their end: ring positions released, chunks held by slot
    output logic                              detach_valid,
    input  logic                              detach_ready,
    output logic           [    VCHUNK_W-1:0] detach_start,
    output logic           [DMOV_NCHUNK_W-1:0] detach_count,
    output tenant_t                           detach_tenant,
    input  logic                              detach_chunk_valid,
    input  logic           [    PCHUNK_W-1:0] detach_chunk,
    output logic                              loose_free_valid,
    input  logic                              loose_free_ready,
    output logic           [    PCHUNK_W-1:0] loose_free_chunk,
    output tenant_t                           loose_free_tenant,
    output logic                              evt_valid,
    input  logic                              evt_ready,
    output piece_evt_t                        evt
);

  localparam int unsigned NOTICE_DEPTH = 4;
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned END_DEPTH = 2;
  localparam int unsigned CREDIT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned REC_W = $bits(dmov_list_rec_t);
  localparam int unsigned SLOT_AW = $clog2(CFG.num_slot);
  // A kept list holds at most 128 entries of 40 bytes plus its offset, so 11 chunks
  localparam int unsigned KEEP_IDX_W = 4;
  localparam int unsigned KEEP_SLOTS = 2 ** KEEP_IDX_W;
  localparam int unsigned KEEP_DEPTH = 4;
  localparam int unsigned INFLIGHT_W = 3;

  typedef struct packed {
    logic [DMOV_NCHUNK_W-1:0] count;
    tenant_t tenant;
  } keep_info_t;

  typedef struct packed {
    logic [SLOT_AW-1:0] slot;
    logic [KEEP_IDX_W-1:0] count;
  } keep_entry_t;

  typedef struct packed {
    logic [VCHUNK_W-1:0] start;
    logic [DMOV_NCHUNK_W-1:0] count;
    tenant_t tenant;
  } free_entry_t;

  // Landing notices
  logic notice_valid;
  logic [TAG_AW-1:0] notice_tag;
  status_t notice_status;
  dmov_list_rec_t notice_record;
  list_landed_t notice_entry;
  logic notice_in_ready;
  logic [$clog2(NOTICE_DEPTH + 1)-1:0] notice_count;

  // Requests
  logic request_valid;
  list_req_t request;
  dmov_list_rec_t request_record;
  logic request_take;
  logic request_line;
  logic request_end;
  logic end_room;
  logic xlate_ready;
  logic [VLINE_W-1:0] request_vline;
  logic [CREDIT_W-1:0] credits_used;
  logic data_in_ready;
  logic data_pop;
  logic [CREDIT_W-1:0] data_count;
  logic free_in_ready;
  logic evt_in_ready;
  logic unused_xlate_data;
  logic [$clog2(END_DEPTH + 1)-1:0] free_fifo_count;
  logic [$clog2(END_DEPTH + 1)-1:0] evt_fifo_count;
  free_entry_t free_in;
  free_entry_t free_out;
  free_entry_t detach_out;
  piece_evt_t evt_in;

  // Kept lists
  logic request_kept_line;
  logic request_release;
  logic request_detach;
  logic keep_room;
  logic detach_in_ready;
  logic [$clog2(END_DEPTH + 1)-1:0] detach_fifo_count;
  logic keep_in_ready;
  logic keep_valid;
  keep_entry_t keep_in;
  keep_entry_t keep_head;
  logic [$clog2(KEEP_DEPTH + 1)-1:0] keep_count;
  logic [KEEP_IDX_W-1:0] keep_index;
  logic keep_last;
  logic [SLOT_AW-1:0] chunk_read_addr;
  logic chunk_read_en;
  logic [KEEP_SLOTS-1:0][PCHUNK_W-1:0] chunks_read;
  logic [KEEP_SLOTS-1:0][PCHUNK_W-1:0] keep_word;
  logic [KEEP_SLOTS-1:0][PCHUNK_W-1:0] keep_word_next;
  logic [KEEP_SLOTS-1:0][PCHUNK_W-1:0] release_word;
  logic [KEEP_IDX_W-1:0] kept_index;
  keep_info_t info_in;
  keep_info_t info_read;
  logic info_read_en;
  logic kept_issue;
  logic kept_valid;
  logic [2:0] kept_offset;
  logic kept_free;
  logic [INFLIGHT_W-1:0] virtual_inflight;
  logic virtual_in;
  logic virtual_out;
  logic xlate_out_valid;
  logic xlate_out_ready;
  logic [LINE_AW-1:0] xlate_out_line;
  logic virtual_free;
  logic release_active;
  logic release_start;
  logic release_give;
  logic release_pending;
  logic [DMOV_NCHUNK_W-1:0] release_left;
  logic [KEEP_IDX_W-1:0] release_index;
  tenant_t release_tenant;
  logic release_done;

  // Keep two copies of the records, one for notices and one for requests
  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH(REC_W)
  ) u_notice_records (
      .clk(clk),
      .write_en(record_en),
      .write_addr(record_tag),
      .write_data(record),
      .read_en(landed_en),
      .read_addr(landed_tag),
      .read_data(notice_record)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH(REC_W)
  ) u_request_records (
      .clk(clk),
      .write_en(record_en),
      .write_addr(record_tag),
      .write_data(record),
      .read_en(list_req_valid && list_req_ready),
      .read_addr(list_req.tag[TAG_AW-1:0]),
      .read_data(request_record)
  );

  // Pass each notice on with its slot and offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_valid <= 1'b0;
    end else begin
      notice_valid <= landed_en;
    end
  end

  always_ff @(posedge clk) begin
    if (landed_en) begin
      notice_tag <= landed_tag;
      notice_status <= landed_status;
    end
  end

  assign notice_entry.tag = tag_t'(notice_tag);
  assign notice_entry.slot = notice_record.slot;
  assign notice_entry.status = notice_status;
  assign notice_entry.offset = notice_record.offset;

  // Leave room for the notice in the record read
  assign landed_room = (notice_count <= ($clog2(NOTICE_DEPTH + 1))'(NOTICE_DEPTH - 2));

  fxn_lib_fifo #(
      .T(list_landed_t),
      .DEPTH(NOTICE_DEPTH)
  ) u_notices (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(notice_valid),
      .in_ready(notice_in_ready),
      .in_data(notice_entry),
      .out_valid(list_landed_valid),
      .out_ready(list_landed_ready),
      .out_data(list_landed),
      .count(notice_count)
  );

  // Hold each request while its record is read. Reads of kept lists skip the chunk map, so a read
  // of one kind waits until the reads of the other kind have reached the buffer port, which keeps
  // the lines in request order. A kept read or release also waits while a detached list is being
  // numbered, because its chunk word may not be written yet.
  assign request_kept_line = request_valid && !request.is_end && request.detached;
  assign request_line = request_valid && !request.is_end && !request.detached;
  assign request_release = request_valid && request.is_end && request.detached;
  assign request_end = request_valid && request.is_end && !request.detached;
  assign request_detach = request_end && request.keep;
  assign end_room = free_in_ready && evt_in_ready && detach_in_ready && keep_room;
  assign virtual_free = (virtual_inflight == '0) && !virtual_in;
  assign kept_issue = request_kept_line && (credits_used != CREDIT_W'(DATA_DEPTH)) && virtual_free &&
      !keep_valid && (!kept_valid || (rd_ready && kept_free));
  assign request_take = (request_line && xlate_ready && !kept_valid &&
                         (credits_used != CREDIT_W'(DATA_DEPTH))) ||
      kept_issue || (request_end && end_room) || release_done;
  assign list_req_ready = !request_valid || request_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (list_req_ready) begin
      request_valid <= list_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (list_req_valid && list_req_ready) begin
      request <= list_req;
    end
  end

  // Read a line of the list
  assign request_vline = {request_record.vbase[VCHUNK_W-1:0], 3'b000} + VLINE_W'(request.line);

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
      .in_valid(request_line && !kept_valid && (credits_used != CREDIT_W'(DATA_DEPTH))),
      .in_ready(xlate_ready),
      .in_vline(request_vline),
      .in_data(1'b0),
      .out_valid(xlate_out_valid),
      .out_ready(xlate_out_ready),
      .out_line(xlate_out_line),
      .out_data(unused_xlate_data)
  );

  // Count virtual reads between the map and the buffer port
  assign virtual_in = request_line && !kept_valid && (credits_used != CREDIT_W'(DATA_DEPTH)) &&
      xlate_ready;
  assign virtual_out = xlate_out_valid && xlate_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      virtual_inflight <= '0;
    end else if (virtual_in != virtual_out) begin
      virtual_inflight <= virtual_in ? virtual_inflight + 1'b1 : virtual_inflight - 1'b1;
    end
  end

  // Read a line of a kept list at its physical chunk
  assign kept_free = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid <= 1'b0;
    end else if (kept_issue) begin
      kept_valid <= 1'b1;
    end else if (rd_ready) begin
      kept_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (kept_issue) begin
      kept_offset <= request.line[2:0];
      kept_index <= request.line[KEEP_IDX_W+2:3];
    end
  end

  assign rd_valid = xlate_out_valid || kept_valid;
  assign rd_line = kept_valid ? {chunks_read[kept_index], kept_offset} : xlate_out_line;
  assign xlate_out_ready = rd_ready && !kept_valid;

  // Count reads from issue until their line leaves, so a result always finds room
  assign data_pop = list_data_valid && list_data_ready;
  assign rd_data_ready = data_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_used <= '0;
    end else begin
      case ({(request_line || request_kept_line) && request_take, data_pop})
        2'b10: credits_used <= credits_used + 1'b1;
        2'b01: credits_used <= credits_used - 1'b1;
        default: credits_used <= credits_used;
      endcase
    end
  end

  fxn_lib_fifo #(
      .T(logic [HDATA_W-1:0]),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_data_valid),
      .in_ready(data_in_ready),
      .in_data(rd_data),
      .out_valid(list_data_valid),
      .out_ready(list_data_ready),
      .out_data(list_data),
      .count(data_count)
  );

  // End a list: free its region and report its piece done
  assign free_in.start = VCHUNK_W'(request_record.vbase);
  assign free_in.count = request_record.chunks;
  assign free_in.tenant = request_record.tenant;

  fxn_lib_fifo #(
      .T(free_entry_t),
      .DEPTH(END_DEPTH)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(request_end && !request.keep && end_room),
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

  // Keep a list past its end: release its ring positions and note its chunks by slot
  fxn_lib_fifo #(
      .T(free_entry_t),
      .DEPTH(END_DEPTH)
  ) u_detach (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(request_detach && end_room),
      .in_ready(detach_in_ready),
      .in_data(free_in),
      .out_valid(detach_valid),
      .out_ready(detach_ready),
      .out_data(detach_out),
      .count(detach_fifo_count)
  );

  assign detach_start = detach_out.start;
  assign detach_count = detach_out.count;
  assign detach_tenant = detach_out.tenant;

  assign keep_room = keep_count <= ($clog2(KEEP_DEPTH + 1))'(KEEP_DEPTH - 1);
  assign keep_in.slot = SLOT_AW'(request.slot);
  assign keep_in.count = KEEP_IDX_W'(request_record.chunks);

  fxn_lib_fifo #(
      .T(keep_entry_t),
      .DEPTH(KEEP_DEPTH)
  ) u_keep (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(request_detach && end_room),
      .in_ready(keep_in_ready),
      .in_data(keep_in),
      .out_valid(keep_valid),
      .out_ready(keep_valid && detach_chunk_valid && keep_last),
      .out_data(keep_head),
      .count(keep_count)
  );

  // Number the detached chunks of each kept list as they come back
  assign keep_last = (keep_index == keep_head.count - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_index <= '0;
    end else if (detach_chunk_valid) begin
      keep_index <= keep_last ? '0 : keep_index + 1'b1;
    end
  end

  assign info_in.count = request_record.chunks;
  assign info_in.tenant = request_record.tenant;

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(keep_info_t))
  ) u_keep_info (
      .clk(clk),
      .write_en(request_detach && end_room),
      .write_addr(SLOT_AW'(request.slot)),
      .write_data(info_in),
      .read_en(info_read_en),
      .read_addr(SLOT_AW'(list_req.slot)),
      .read_data(info_read)
  );

  assign info_read_en = list_req_valid && list_req_ready && list_req.is_end && list_req.detached;

  // Gather a kept list's chunks and write them as one word of its slot
  always_comb begin
    keep_word_next = keep_word;
    keep_word_next[keep_index] = detach_chunk;
  end

  always_ff @(posedge clk) begin
    if (detach_chunk_valid) begin
      keep_word <= keep_word_next;
    end
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH(KEEP_SLOTS * PCHUNK_W)
  ) u_kept_chunks (
      .clk(clk),
      .write_en(detach_chunk_valid && keep_last),
      .write_addr(keep_head.slot),
      .write_data(keep_word_next),
      .read_en(chunk_read_en),
      .read_addr(chunk_read_addr),
      .read_data(chunks_read)
  );

  assign chunk_read_en = kept_issue || release_start;
  assign chunk_read_addr = SLOT_AW'(request.slot);

  // Give a kept list's chunks back one a cycle
  assign release_start = request_release && !release_active && !release_pending && !kept_valid &&
      !keep_valid;
  assign loose_free_valid = release_active && (release_left != '0);
  assign release_give = loose_free_valid && loose_free_ready;
  assign release_done = request_release && release_active && (release_left == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pending <= 1'b0;
      release_active <= 1'b0;
    end else begin
      release_pending <= release_start;
      if (release_pending) begin
        release_active <= 1'b1;
      end else if (release_done) begin
        release_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_pending) begin
      release_word <= chunks_read;
      release_left <= info_read.count;
      release_tenant <= info_read.tenant;
      release_index <= '0;
    end else if (release_give) begin
      release_left <= release_left - 1'b1;
      release_index <= release_index + 1'b1;
    end
  end

  assign loose_free_chunk = release_word[release_index];
  assign loose_free_tenant = release_tenant;

  assign evt_in.tag = request.tag;
  assign evt_in.kind = PEV_LIST_DONE;
  assign evt_in.status = request.status;
  assign evt_in.blk = '0;

  fxn_lib_fifo #(
      .T(piece_evt_t),
      .DEPTH(END_DEPTH)
  ) u_evt (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(request_end && end_room),
      .in_ready(evt_in_ready),
      .in_data(evt_in),
      .out_valid(evt_valid),
      .out_ready(evt_ready),
      .out_data(evt),
      .count(evt_fifo_count)
  );

  logic unused_status;
  assign unused_status = ^{unused_xlate_data, data_count, free_fifo_count, evt_fifo_count,
                          request_record.offset, request_record.slot, notice_in_ready,
                          notice_record.vbase, notice_record.chunks, notice_record.tenant,
                          detach_fifo_count, keep_in_ready, kept_free};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) notice_valid |-> notice_in_ready)
  else $error("fxn_dmov_list: landing notice finds a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> data_in_ready)
  else $error("fxn_dmov_list: list line finds a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) list_req_valid && !list_req_ready |=>
      list_req_valid && $stable(
      list_req
  ))
  else $error("fxn_dmov_list: request changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) list_landed_valid && !list_landed_ready |=>
      list_landed_valid && $stable(
      list_landed
  ))
  else $error("fxn_dmov_list: landing notice changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) detach_chunk_valid |-> keep_valid)
  else $error("fxn_dmov_list: detached chunk with no kept list waiting");
  assert property (@(posedge clk) disable iff (!rst_n) request_detach |->
      32'(request_record.chunks) <= 32'(2 ** KEEP_IDX_W))
  else $error("fxn_dmov_list: kept list larger than its chunk table");
  assert property (@(posedge clk) disable iff (!rst_n) !(kept_valid && xlate_out_valid))
  else $error("fxn_dmov_list: kept and mapped reads at the buffer port together");
  assert property (@(posedge clk) disable iff (!rst_n) request_line |-> request_record.chunks != '0)
  else $error("fxn_dmov_list: line read of a list with no region");
  assert property (@(posedge clk) disable iff (!rst_n)
      request_line |-> (VLINE_W'(request.line) >> 3) < VLINE_W'(request_record.chunks))
  else $error("fxn_dmov_list: line read past the list region");
`endif

endmodule
