// Media write stream generator

module fxn_dmov_mout
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    localparam int unsigned PCHUNK_W = $clog2(CFG.buf_lines) - 3,
    localparam int unsigned VCHUNK_W = PCHUNK_W + 1,
    localparam int unsigned LINE_AW = PCHUNK_W + 3,
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Landed write pieces
    input  logic                             landed_write_en,
    input  logic         [       TAG_AW-1:0] landed_write_tag,
    input  dmov_landed_t                     landed_write_data,
    input  logic                             landed_write_strip,
    // Staged Copy pieces, written when host-in writes none
    input  logic                             stage_write_en,
    input  logic         [       TAG_AW-1:0] stage_write_tag,
    input  dmov_landed_t                     stage_write_data,
    input  logic                             side_write_en,
    input  logic         [       TAG_AW-1:0] side_write_tag,
    input  logic         [       META_W-1:0] side_write_data,
    // Pieces of zero blocks, written when neither of the above writes
    input  logic                             zero_write_valid,
    output logic                             zero_write_ready,
    input  logic         [       TAG_AW-1:0] zero_write_tag,
    input  dmov_landed_t                     zero_write_data,
    // Protection settings by tag
    input  logic                             pi_set_valid,
    input  tag_t                             pi_set_tag,
    input  pi_ctl_t                          pi_set_ctl,
    // Write go from the media port
    input  logic                             wr_go_valid,
    output logic                             wr_go_ready,
    input  tag_t                             wr_go_tag,
    // Host compare regions from the Compare engine
    input  logic                             cmp_go_valid,
    output logic                             cmp_go_ready,
    input  tag_t                             cmp_go_tag,
    input  dmov_landed_t                     cmp_go_info,
    output logic                             cmp_host_valid,
    input  logic                             cmp_host_ready,
    output logic         [      HDATA_W-1:0] cmp_host_data,
    output logic         [       META_W-1:0] cmp_host_meta,
    output logic                             cmp_host_last,
    // Chunk map
    input  logic                             map_write_en,
    input  logic         [     VCHUNK_W-1:0] map_write_addr,
    input  logic         [     PCHUNK_W-1:0] map_write_data,
    input  logic         [     VCHUNK_W-1:0] map_tail,
    input  logic         [       VCHUNK_W:0] map_filled,
    // Buffer read port
    output logic                             rd_valid,
    input  logic                             rd_ready,
    output logic         [      LINE_AW-1:0] rd_line,
    input  logic                             rd_data_valid,
    output logic                             rd_data_ready,
    input  logic         [      HDATA_W-1:0] rd_data,
    input  logic         [       META_W-1:0] rd_meta,
    // Media write stream
    output logic                             med_wr_tvalid,
    input  logic                             med_wr_tready,
    output logic         [      HDATA_W-1:0] med_wr_tdata,
    output logic         [       META_W-1:0] med_wr_tmeta,
    output tag_t                             med_wr_tid,
    output logic                             med_wr_tlast,
    output logic                             med_wr_tuser_abort,
    // Sent pieces
    output logic                             evt_valid,
    input  logic                             evt_ready,
    output piece_evt_t                       evt,
    // Chunks handed back
    output logic                             free_valid,
    input  logic                             free_ready,
    output logic         [DMOV_VCHUNK_W-1:0] free_start,
    output logic         [DMOV_NCHUNK_W-1:0] free_count,
    output logic         [     TENANT_W-1:0] free_tenant
);

  localparam int unsigned VLINE_W = VCHUNK_W + 3;
  localparam int unsigned REL_W = 12;
  localparam int unsigned POS_W = 18;
  localparam int unsigned STEP_DEPTH = 8;

  typedef enum logic [2:0] {
    GEN_IDLE,
    GEN_META,
    GEN_DATA,
    GEN_FREE_DATA,
    GEN_FREE_META
  } gen_state_e;

  gen_state_e gen_state;
  dmov_landed_t info;
  dmov_landed_t table_read;
  logic [TAG_AW-1:0] table_write_tag;
  dmov_landed_t table_write_data;
  logic [META_W-1:0] side_read;
  logic [META_W-1:0] side_meta;
  logic fill_pending;
  tag_t fill_tag;
  logic next_valid;
  dmov_landed_t next_info;
  logic [META_W-1:0] next_side;
  pi_ctl_t ctl_read;
  pi_ctl_t next_ctl;
  tag_t next_tag;
  logic start;
  logic final_free;
  logic gen_leave;
  tag_t tag;
  logic go_slot_free;
  logic prefer_compare;
  logic fill_compare;
  dmov_landed_t fill_info;
  logic next_compare;
  logic gen_compare;
  dmov_mstep_t step_entry;

  logic [DMOV_NBLK_W-1:0] block;
  logic [5:0] line_in_block;
  logic [POS_W-1:0] data_pos;
  logic [POS_W-1:0] meta_stream_pos;
  logic [REL_W-1:0] data_prev_id;
  logic [REL_W-1:0] data_cur_id;
  logic [REL_W-1:0] meta_prev_id;
  logic [REL_W-1:0] meta_cur_id;
  logic data_prev_ok;
  logic data_cur_ok;
  logic meta_prev_ok;
  logic meta_cur_ok;
  logic [DMOV_NCHUNK_W-1:0] data_front;
  logic [DMOV_NCHUNK_W-1:0] meta_front;

  logic [6:0] meta_bytes;
  logic [5:0] lines_per_block;
  logic [REL_W-1:0] meta_base;
  logic [POS_W-1:0] meta_pos;
  logic [REL_W-1:0] meta_line_first;
  logic [REL_W-1:0] meta_line_last;
  logic [REL_W-1:0] data_line;
  logic [5:0] data_shift;

  logic meta_load;
  logic [REL_W-1:0] meta_load_line;
  logic meta_extract;
  logic meta_low_cur;
  logic meta_high_cur;
  logic data_load;
  logic [REL_W-1:0] data_load_line;
  logic data_emit;
  logic data_low_cur;
  logic data_high_cur;
  dmov_source_e data_source;

  dmov_mstep_t step;
  logic step_valid;
  logic step_ready;
  logic step_reads;
  logic read_in_ready;
  logic issue;
  logic block_done;
  logic piece_done;
  logic [REL_W-1:0] read_rel;
  logic [DMOV_NCHUNK_W-1:0] read_chunk;
  logic [$clog2(STEP_DEPTH+1)-1:0] step_count;
  dmov_mstep_t step_out;
  logic step_out_valid;
  logic step_out_ready;

  logic align_valid;
  logic align_ready;
  logic [HDATA_W-1:0] align_data;
  logic [META_W-1:0] align_meta;
  tag_t align_tag;
  logic align_last;
  logic ctl_in_ready;

  // Landed layout by tag
  assign zero_write_ready = !landed_write_en && !stage_write_en;

  always_comb begin
    table_write_tag = zero_write_tag;
    table_write_data = zero_write_data;
    if (landed_write_en) begin
      table_write_tag = landed_write_tag;
      table_write_data = landed_write_data;
      // The write region of a fused pair whose Write strips the PI holds data alone
      if (landed_write_strip) begin
        table_write_data.md8 = '0;
        table_write_data.extended = 1'b0;
        table_write_data.has_meta = 1'b0;
        table_write_data.meta_packed = 1'b0;
        table_write_data.side_meta = 1'b0;
        table_write_data.meta_offset = '0;
      end
    end else if (stage_write_en) begin
      table_write_tag = stage_write_tag;
      table_write_data = stage_write_data;
    end
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH($bits(dmov_landed_t))
  ) u_landed_table (
      .clk(clk),
      .write_en(landed_write_en || stage_write_en || zero_write_valid),
      .write_addr(table_write_tag),
      .write_data(table_write_data),
      .read_en(wr_go_valid && wr_go_ready),
      .read_addr(wr_go_tag[TAG_AW-1:0]),
      .read_data(table_read)
  );

  // Metadata of one-block pieces that skipped the buffer
  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH(META_W)
  ) u_side_table (
      .clk(clk),
      .write_en(side_write_en),
      .write_addr(side_write_tag),
      .write_data(side_write_data),
      .read_en(wr_go_valid && wr_go_ready),
      .read_addr(wr_go_tag[TAG_AW-1:0]),
      .read_data(side_read)
  );

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH($bits(pi_ctl_t))
  ) u_ctl_table (
      .clk(clk),
      .write_en(pi_set_valid),
      .write_addr(pi_set_tag[TAG_AW-1:0]),
      .write_data(pi_set_ctl),
      .read_en(wr_go_valid && wr_go_ready),
      .read_addr(wr_go_tag[TAG_AW-1:0]),
      .read_data(ctl_read)
  );

  // Look up the next piece while the current one streams, taking writes and compares in turn
  assign go_slot_free = !next_valid && !fill_pending;
  assign wr_go_ready  = go_slot_free && (!cmp_go_valid || !prefer_compare);
  assign cmp_go_ready = go_slot_free && (!wr_go_valid || prefer_compare);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pending <= 1'b0;
      next_valid <= 1'b0;
      prefer_compare <= 1'b0;
    end else begin
      fill_pending <= (wr_go_valid && wr_go_ready) || (cmp_go_valid && cmp_go_ready);
      if (fill_pending) begin
        next_valid <= 1'b1;
      end else if (start) begin
        next_valid <= 1'b0;
      end
      if (wr_go_valid && wr_go_ready) begin
        prefer_compare <= 1'b1;
      end else if (cmp_go_valid && cmp_go_ready) begin
        prefer_compare <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_go_valid && wr_go_ready) begin
      fill_tag <= wr_go_tag;
      fill_compare <= 1'b0;
    end else if (cmp_go_valid && cmp_go_ready) begin
      fill_tag <= cmp_go_tag;
      fill_compare <= 1'b1;
      fill_info <= cmp_go_info;
    end
    if (fill_pending) begin
      next_info <= fill_compare ? fill_info : table_read;
      next_side <= side_read;
      next_ctl <= ctl_read;
      next_tag <= fill_tag;
      next_compare <= fill_compare;
    end
  end

  // Block geometry
  assign meta_bytes = {info.md8, 3'b000};
  assign lines_per_block = info.lba_4k ? 6'd63 : 6'd7;
  always_comb begin
    if (info.extended) begin
      meta_base = '0;
    end else if (info.meta_packed) begin
      meta_base = info.lba_4k ? REL_W'(65) : REL_W'(9);
    end else begin
      meta_base = REL_W'(info.data_chunks) << 3;
    end
  end
  assign meta_pos = info.extended ? data_pos + (info.lba_4k ? POS_W'(4096) : POS_W'(512)) : meta_stream_pos;
  assign meta_line_first = meta_base + REL_W'(meta_pos >> 6);
  assign meta_line_last = meta_base + REL_W'((meta_pos + POS_W'(meta_bytes) - 1'b1) >> 6);
  assign data_line = REL_W'(data_pos >> 6) + REL_W'(line_in_block);
  assign data_shift = data_pos[5:0];

  // Bring the block's metadata window into the meta registers
  always_comb begin
    meta_load = 1'b0;
    meta_load_line = meta_line_first;
    meta_extract = 1'b0;
    meta_low_cur = 1'b1;
    meta_high_cur = 1'b1;
    if (meta_line_first == meta_line_last) begin
      if (meta_cur_ok && meta_cur_id == meta_line_first) begin
        meta_extract = 1'b1;
      end else if (meta_prev_ok && meta_prev_id == meta_line_first) begin
        meta_extract  = 1'b1;
        meta_low_cur  = 1'b0;
        meta_high_cur = 1'b0;
      end else begin
        meta_load = 1'b1;
        meta_extract = 1'b1;
      end
    end else begin
      meta_low_cur = 1'b0;
      if (meta_prev_ok && meta_prev_id == meta_line_first && meta_cur_ok &&
          meta_cur_id == meta_line_last) begin
        meta_extract = 1'b1;
      end else if (meta_cur_ok && meta_cur_id == meta_line_first) begin
        meta_load = 1'b1;
        meta_load_line = meta_line_last;
        meta_extract = 1'b1;
      end else begin
        meta_load = 1'b1;
      end
    end
  end

  // Slide the data window to the next output line
  always_comb begin
    data_load = 1'b0;
    data_load_line = data_line;
    data_emit = 1'b0;
    data_low_cur = 1'b1;
    data_high_cur = 1'b1;
    if (data_shift == '0) begin
      data_emit = 1'b1;
      if (!(data_cur_ok && data_cur_id == data_line)) begin
        data_load = 1'b1;
      end
    end else begin
      data_low_cur = 1'b0;
      if (data_prev_ok && data_prev_id == data_line && data_cur_ok &&
          data_cur_id == data_line + 1'b1) begin
        data_emit = 1'b1;
      end else if (data_cur_ok && data_cur_id == data_line) begin
        data_load = 1'b1;
        data_load_line = data_line + 1'b1;
        data_emit = 1'b1;
      end else begin
        data_load = 1'b1;
      end
    end
    if (meta_cur_ok && meta_cur_id == data_load_line) begin
      data_source = SOURCE_META_CUR;
    end else if (meta_prev_ok && meta_prev_id == data_load_line) begin
      data_source = SOURCE_META_PREV;
    end else begin
      data_source = SOURCE_BUFFER;
    end
  end

  // Compose this cycle's step
  always_comb begin
    step = '0;
    step.tag = tag;
    step.tenant = info.tenant;
    step.raw = info.raw;
    step.zero = info.zero;
    step.meta_low_cur = meta_low_cur;
    step.meta_high_cur = meta_high_cur;
    step.meta_shift = meta_pos[5:0];
    step.data_low_cur = data_low_cur;
    step.data_high_cur = data_high_cur;
    step.data_shift = data_shift;
    step.lane = line_in_block[2:0] + info.md8[2:0];
    step.lane_valid = (7'(line_in_block) + 7'(info.md8)) > 7'(lines_per_block);
    step.side_valid = info.side_meta;
    step.side_meta = side_meta;
    step_valid = 1'b0;
    read_rel = data_load_line;
    case (gen_state)
      GEN_META: begin
        step_valid = 1'b1;
        if (meta_load) begin
          step.load = LOAD_META;
          step.source = SOURCE_BUFFER;
          step.extract = meta_extract;
          read_rel = meta_load_line;
        end else begin
          step.extract = 1'b1;
          step.load = data_load ? LOAD_DATA : LOAD_NONE;
          step.source = data_source;
          step.emit = data_emit;
        end
      end
      GEN_DATA: begin
        step_valid  = 1'b1;
        step.load   = (data_load && !info.zero) ? LOAD_DATA : LOAD_NONE;
        step.source = data_source;
        step.emit   = data_emit || info.zero;
      end
      GEN_FREE_DATA: begin
        step_valid = (data_front != info.data_chunks);
        step.free_valid = 1'b1;
        step.free_start = DMOV_VCHUNK_W'(info.vbase[VCHUNK_W-1:0] + VCHUNK_W'(data_front));
        step.free_count = info.data_chunks - data_front;
      end
      GEN_FREE_META: begin
        step_valid = (meta_front != info.chunks);
        step.free_valid = 1'b1;
        step.free_start = DMOV_VCHUNK_W'(info.vbase[VCHUNK_W-1:0] + VCHUNK_W'(meta_front));
        step.free_count = info.chunks - meta_front;
      end
      default: ;
    endcase
    step_reads = (step.load != LOAD_NONE) && (step.source == SOURCE_BUFFER);
    read_chunk = DMOV_NCHUNK_W'(read_rel >> 3);
    // Release chunks the stream has moved past
    if (step_reads && step.load == LOAD_DATA && read_chunk > data_front) begin
      step.free_valid = 1'b1;
      step.free_start = DMOV_VCHUNK_W'(info.vbase[VCHUNK_W-1:0] + VCHUNK_W'(data_front));
      step.free_count = read_chunk - data_front;
    end else if (step_reads && step.load == LOAD_META && !info.extended && read_chunk > meta_front) begin
      step.free_valid = 1'b1;
      step.free_start = DMOV_VCHUNK_W'(info.vbase[VCHUNK_W-1:0] + VCHUNK_W'(meta_front));
      step.free_count = read_chunk - meta_front;
    end
    block_done = step.emit && (line_in_block == lines_per_block);
    piece_done = block_done && (block == info.blocks - 1'b1);
    step.last  = piece_done;
    // Release the whole remaining range with the last beat when no metadata chunk has gone yet
    final_free = piece_done && (meta_front == info.data_chunks) && !info.zero;
    if (final_free) begin
      step.free_valid = 1'b1;
      step.free_start = DMOV_VCHUNK_W'(info.vbase[VCHUNK_W-1:0] + VCHUNK_W'(data_front));
      step.free_count = info.chunks - data_front;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_compare <= 1'b0;
    end else if (start) begin
      gen_compare <= next_compare;
    end
  end

  // Compare regions are freed by the Compare engine, so their pieces skip the free steps
  // Zero pieces hold no chunks at all
  assign gen_leave = final_free || (piece_done && (gen_compare || info.zero));
  assign issue = step_valid && step_ready && (!step_reads || read_in_ready);
  assign start = next_valid && ctl_in_ready && ((gen_state == GEN_IDLE) || (issue && gen_leave));

  always_comb begin
    step_entry = step;
    step_entry.free_valid = step.free_valid && !gen_compare;
  end

  // Advance the generator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state <= GEN_IDLE;
      data_prev_ok <= 1'b0;
      data_cur_ok <= 1'b0;
      meta_prev_ok <= 1'b0;
      meta_cur_ok <= 1'b0;
    end else begin
      case (gen_state)
        GEN_IDLE: ;
        GEN_FREE_DATA: begin
          if (issue || !step_valid) begin
            gen_state <= GEN_FREE_META;
          end
        end
        GEN_FREE_META: begin
          if (issue || !step_valid) begin
            gen_state <= GEN_IDLE;
          end
        end
        default: begin
          if (issue) begin
            if (step.load == LOAD_DATA) begin
              data_prev_ok <= data_cur_ok;
              data_cur_ok  <= 1'b1;
            end
            if (step.load == LOAD_META) begin
              meta_prev_ok <= meta_cur_ok;
              meta_cur_ok  <= 1'b1;
            end
            if (gen_state == GEN_META && step.extract) begin
              gen_state <= GEN_DATA;
            end
            if (piece_done) begin
              gen_state <= gen_leave ? GEN_IDLE : GEN_FREE_DATA;
            end else if (block_done && info.md8 != '0 && !info.side_meta) begin
              gen_state <= GEN_META;
            end else if (block_done) begin
              gen_state <= GEN_DATA;
            end
          end
        end
      endcase
      if (start) begin
        gen_state <= (next_info.md8 != '0 && !next_info.side_meta) ? GEN_META : GEN_DATA;
        data_prev_ok <= 1'b0;
        data_cur_ok <= 1'b0;
        meta_prev_ok <= 1'b0;
        meta_cur_ok <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      tag <= next_tag;
      info <= next_info;
      side_meta <= next_side;
      block <= '0;
      line_in_block <= '0;
      data_pos <= POS_W'(next_info.data_offset);
      meta_stream_pos <= POS_W'(next_info.meta_offset);
      data_front <= '0;
      meta_front <= next_info.data_chunks;
    end else if (issue && (gen_state == GEN_META || gen_state == GEN_DATA)) begin
      if (step.load == LOAD_DATA) begin
        data_prev_id <= data_cur_id;
        data_cur_id  <= data_load_line;
      end
      if (step.load == LOAD_META) begin
        meta_prev_id <= meta_cur_id;
        meta_cur_id  <= meta_load_line;
      end
      if (step.free_valid && step.load == LOAD_DATA) begin
        data_front <= read_chunk;
      end
      if (step.free_valid && step.load == LOAD_META) begin
        meta_front <= read_chunk;
      end
      if (block_done) begin
        line_in_block <= '0;
        block <= block + 1'b1;
        data_pos <= data_pos + (info.lba_4k ? POS_W'(4096) : POS_W'(512)) +
            (info.extended ? POS_W'(meta_bytes) : '0);
        meta_stream_pos <= meta_stream_pos + POS_W'(meta_bytes);
      end else if (step.emit) begin
        line_in_block <= line_in_block + 1'b1;
      end
    end
  end

  // Read the lines the step needs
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
      .in_valid(step_valid && step_ready && step_reads),
      .in_ready(read_in_ready),
      .in_vline({info.vbase[VCHUNK_W-1:0], 3'b0} + VLINE_W'(read_rel)),
      .in_data(1'b0),
      .out_valid(rd_valid),
      .out_ready(rd_ready),
      .out_line(rd_line),
      .out_data(unused_read_payload)
  );

  fxn_lib_fifo #(
      .T(dmov_mstep_t),
      .DEPTH(STEP_DEPTH)
  ) u_step_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_ready(step_ready),
      .in_data(step_entry),
      .out_valid(step_out_valid),
      .out_ready(step_out_ready),
      .out_data(step_out),
      .count(step_count)
  );

  fxn_dmov_malign u_align (
      .clk(clk),
      .rst_n(rst_n),
      .step_valid(step_out_valid),
      .step_ready(step_out_ready),
      .step(step_out),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data(rd_data),
      .rd_meta(rd_meta),
      .med_wr_tvalid(align_valid),
      .med_wr_tready(align_ready),
      .med_wr_tdata(align_data),
      .med_wr_tmeta(align_meta),
      .med_wr_tid(align_tag),
      .med_wr_tlast(align_last),
      .free_valid(free_valid),
      .free_ready(free_ready),
      .free_start(free_start),
      .free_count(free_count),
      .free_tenant(free_tenant)
  );

  // Protect and send the aligned stream
  fxn_dmov_mpi u_mpi (
      .clk(clk),
      .rst_n(rst_n),
      .piece_valid(start),
      .piece_ready(ctl_in_ready),
      .piece_compare(next_compare),
      .piece_pi(next_ctl),
      .piece_blocks(next_info.blocks),
      .align_valid(align_valid),
      .align_ready(align_ready),
      .align_data(align_data),
      .align_meta(align_meta),
      .align_tag(align_tag),
      .align_last(align_last),
      .cmp_host_valid(cmp_host_valid),
      .cmp_host_ready(cmp_host_ready),
      .cmp_host_data(cmp_host_data),
      .cmp_host_meta(cmp_host_meta),
      .cmp_host_last(cmp_host_last),
      .med_wr_tvalid(med_wr_tvalid),
      .med_wr_tready(med_wr_tready),
      .med_wr_tdata(med_wr_tdata),
      .med_wr_tmeta(med_wr_tmeta),
      .med_wr_tid(med_wr_tid),
      .med_wr_tlast(med_wr_tlast),
      .med_wr_tuser_abort(med_wr_tuser_abort),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt)
  );

  logic unused_status;
  assign unused_status = ^{info, step_count};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && step_reads |-> (read_rel >> 3) < REL_W'(info.chunks))
  else $error("fxn_dmov_mout: read outside the landing area");
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && step_reads && step.load == LOAD_DATA |-> DMOV_NCHUNK_W'(read_rel >> 3) >= data_front)
  else $error("fxn_dmov_mout: data read behind released chunks");
  assert property (@(posedge clk) disable iff (!rst_n) !(landed_write_en && stage_write_en))
  else $error("fxn_dmov_mout: staged record written beside a landed one");
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && info.zero && (gen_state == GEN_DATA) |-> !step_reads && !step.free_valid)
  else $error("fxn_dmov_mout: zero piece reads or frees the buffer");
  assert property (@(posedge clk) disable iff (!rst_n) start && next_info.zero |->
      !next_compare && (next_info.md8 == '0) && (next_info.chunks == '0))
  else $error("fxn_dmov_mout: zero piece with buffer lines");
  assert property (@(posedge clk) disable iff (!rst_n) wr_go_valid && !wr_go_ready |=> wr_go_valid)
  else $error("fxn_dmov_mout: write go withdrawn");
`endif

endmodule
