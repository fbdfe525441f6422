// Data mover unit testbench

module tb_dmov;
  import fxn_pkg::*;
  import fxn_tb_pi_ref_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_FORMAT = 10;
  localparam int PAGE = 4096;
  localparam int LAND_LIMIT = 700;
  // A segment of another tenant may wait behind a capped tenant's older segments and busy slots,
  // which host-in takes or steps over at one a cycle
  localparam int LANDING_CAP = fxn_dmov_pkg::DMOV_LANDING_CAP;
  localparam int CAPPED_LAND_LIMIT = LAND_LIMIT + LANDING_CAP + fxn_dmov_pkg::DMOV_LAND_SLOTS - 1;
  localparam int FLOOD_PIECES = 250;
  // Two-slot pieces that carry the take position once round the ring past a capped tenant
  localparam int STEP_PIECES = (fxn_dmov_pkg::DMOV_LAND_SLOTS + 44) / 2;
  localparam int SLOW_READ = 100;
  localparam int SECOND_SLOT = 256;
  localparam int SHARED_SLOT = 500;
  // Namespace 10 + f has format f with protection information
  localparam int PI_NS_BASE = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  ns_cfg_t ns_cfg[CFG.num_ns];
  tenant_cfg_t tenant_cfg[CFG.num_tenant];
  logic ctx_valid = 1'b0;
  cmd_ctx_t ctx = '0;
  logic piece_valid = 1'b0;
  logic piece_ready;
  logic credit_valid;
  piece_credit_t credit;
  logic credit_room;
  logic [CFG.num_tenant-1:0] tenant_hold;
  assign credit_room = 1'b1;
  piece_t piece = '0;
  logic evt_valid;
  logic evt_ready = 1'b0;
  piece_evt_t evt;
  logic seg_req_valid;
  logic seg_req_ready = 1'b0;
  seg_req_t seg_req;
  logic seg_valid = 1'b0;
  logic seg_ready;
  seg_t seg = '0;
  logic hrd_valid;
  logic hrd_ready = 1'b0;
  hrd_req_t hrd;
  logic hrd_beat_valid = 1'b0;
  logic hrd_beat_ready;
  hrd_beat_t hrd_beat = '0;
  logic hwr_valid;
  logic hwr_ready = 1'b0;
  hwr_req_t hwr;
  logic hwr_beat_valid;
  logic hwr_beat_ready = 1'b0;
  hwr_beat_t hwr_beat;
  logic mbeat_valid = 1'b0;
  logic mbeat_ready;
  med_beat_t mbeat = '0;
  logic wr_go_valid = 1'b0;
  logic wr_go_ready;
  tag_t wr_go_tag = '0;
  logic med_wr_tvalid;
  logic med_wr_tready = 1'b0;
  logic [HDATA_W-1:0] med_wr_tdata;
  logic [META_W-1:0] med_wr_tmeta;
  tag_t med_wr_tid;
  logic med_wr_tlast;
  logic med_wr_tuser_abort;

  logic cmp_media_valid = 1'b0;
  logic cmp_media_ready;
  piece_evt_t cmp_media_evt = '0;
  logic list_landed_valid;
  list_landed_t list_landed;
  logic list_req_ready;
  logic list_data_valid;
  logic [HDATA_W-1:0] list_data;

  // Values the stubs give the ports
  bit ctx_send_valid = 1'b0;
  cmd_ctx_t ctx_send = '0;
  bit piece_send_valid = 1'b0;
  piece_t piece_send = '0;
  bit seg_send_valid = 1'b0;
  seg_t seg_send = '0;
  bit mbeat_send_valid = 1'b0;
  med_beat_t mbeat_send = '0;

  // No Copy pieces run here
  logic copy_piece_valid;
  copy_piece_t copy_piece;
  logic copy_stage_ready;

  fxn_dmov #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .credit_valid(credit_valid),
      .credit(credit),
      .credit_room(credit_room),
      .tenant_hold(tenant_hold),
      .verify_slot_request(1'b0),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt),
      .seg_req_valid(seg_req_valid),
      .seg_req_ready(seg_req_ready),
      .seg_req(seg_req),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg(seg),
      .hrd_valid(hrd_valid),
      .hrd_ready(hrd_ready),
      .hrd(hrd),
      .hrd_beat_valid(hrd_beat_valid),
      .hrd_beat_ready(hrd_beat_ready),
      .hrd_beat(hrd_beat),
      .hwr_valid(hwr_valid),
      .hwr_ready(hwr_ready),
      .hwr(hwr),
      .hwr_beat_valid(hwr_beat_valid),
      .hwr_beat_ready(hwr_beat_ready),
      .hwr_beat(hwr_beat),
      .mbeat_valid(mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .mbeat(mbeat),
      .wr_go_valid(wr_go_valid),
      .wr_go_ready(wr_go_ready),
      .wr_go_tag(wr_go_tag),
      .med_wr_tvalid(med_wr_tvalid),
      .med_wr_tready(med_wr_tready),
      .med_wr_tdata(med_wr_tdata),
      .med_wr_tmeta(med_wr_tmeta),
      .med_wr_tid(med_wr_tid),
      .med_wr_tlast(med_wr_tlast),
      .med_wr_tuser_abort(med_wr_tuser_abort),
      .cmp_media_valid(cmp_media_valid),
      .cmp_media_ready(cmp_media_ready),
      .cmp_media_evt(cmp_media_evt),
      .list_landed_valid(list_landed_valid),
      .list_landed_ready(1'b1),
      .list_landed(list_landed),
      .list_req_valid(1'b0),
      .list_req_ready(list_req_ready),
      .list_req('0),
      .list_data_valid(list_data_valid),
      .list_data_ready(1'b1),
      .list_data(list_data),
      .copy_piece_valid(copy_piece_valid),
      .copy_piece(copy_piece),
      .copy_piece_room(1'b1),
      .copy_stage_valid(1'b0),
      .copy_stage_ready(copy_stage_ready),
      .copy_stage('0)
  );

  // Namespace formats under test: block size and metadata layout
  int fmt_block[NUM_FORMAT] = '{512, 512, 512, 512, 512, 4096, 4096, 4096, 4096, 4096};
  int fmt_meta [NUM_FORMAT] = '{0, 8, 8, 64, 64, 0, 8, 64, 64, 8};
  bit fmt_ext  [NUM_FORMAT] = '{0, 1, 0, 1, 0, 0, 1, 0, 1, 0};

  // Model state per piece in flight
  typedef struct {
    bit is_write;
    piece_op_e op;
    int fmt;
    int nblk;
    int blk_offset;
    int data_in_page;
    int meta_in_page;
    int data_pages[$];
    int meta_pages[$];
    int data2_in_page;
    int meta2_in_page;
    int data2_pages[$];
    int meta2_pages[$];
    int seg_err_data2;
    int need;
    int host_chunks;
    int media_chunks;
    int vbase;
    bit granted;
    bit host_landed;
    bit stream_done;
    bit event_seen;
    bit compare_seen;
    bit compare_passed;
    int diff_block;
    int seg_err_data;
    int seg_err_meta;
    bit resp_err;
    int media_err_block;
    int epoch;
    bit shared;
    status_t expect_status;
    int ns;
    bit strip;
    int cut_data;
    int cut_meta;
    int walk_gap;
  } piece_model_t;

  piece_model_t model[int];
  int tag_pool[$];
  int next_page = 16;
  int epoch_count = 0;
  int errors = 0;
  int pieces_done = 0;
  int pieces_sent = 0;
  int page_owner[int];
  bit busy_mode = 0;
  int ready_percent = 70;
  bit inject_errors = 0;
  bit shared_buffer = 0;
  int fixed_in_page = -1;
  int shared_data_pages[$];
  int shared_meta_pages[$];
  int shared_meta_in_page = 0;
  bit bad_line[longint];
  int bad_data_reads = 0;
  int bad_meta_reads = 0;
  int merged_data_fails = 0;
  int merged_meta_fails = 0;

  function automatic byte host_byte(longint addr);
    longint mix;
    mix = (addr * 64'h9E3779B97F4A7C15) ^ (addr >> 7);
    return byte'(mix[39:32] ^ mix[15:8]);
  endfunction

  function automatic byte media_byte(int epoch, int block, int index);
    int mix;
    mix = epoch * 7919 + block * 104729 + index * 31 + (index >> 5) * 977;
    return byte'(mix ^ (mix >> 11));
  endfunction

  function automatic int unit_bytes(int fmt);
    return fmt_block[fmt] + (fmt_ext[fmt] ? fmt_meta[fmt] : 0);
  endfunction

  // Host address of a byte of the command's data or metadata buffer
  function automatic longint data_addr(int tag, int offset);
    int virt;
    virt = model[tag].data_in_page + offset;
    return longint'(model[tag].data_pages[virt/PAGE]) * PAGE + (virt % PAGE);
  endfunction

  function automatic longint meta_addr(int tag, int offset);
    int virt;
    virt = model[tag].meta_in_page + offset;
    return longint'(model[tag].meta_pages[virt/PAGE]) * PAGE + (virt % PAGE);
  endfunction

  function automatic longint data2_addr(int tag, int offset);
    int virt;
    virt = model[tag].data2_in_page + offset;
    return longint'(model[tag].data2_pages[virt/PAGE]) * PAGE + (virt % PAGE);
  endfunction

  function automatic longint meta2_addr(int tag, int offset);
    int virt;
    virt = model[tag].meta2_in_page + offset;
    return longint'(model[tag].meta2_pages[virt/PAGE]) * PAGE + (virt % PAGE);
  endfunction

  // Buffer chunks a piece should be granted, from the region rules
  function automatic void size_piece(ref piece_model_t entry);
    int block;
    int meta;
    int block_lines;
    int meta_lines;
    int spare;
    bit side;
    block = fmt_block[entry.fmt];
    meta = fmt_meta[entry.fmt];
    block_lines = entry.nblk * block / 64;
    meta_lines = (entry.nblk * meta + 63) / 64;
    spare = (entry.op == POP_WRITE && !fmt_ext[entry.fmt] &&
             (entry.data_in_page + entry.blk_offset * block) % 64 == 0) ? 0 : 1;
    side = (entry.op == POP_WRITE) && (entry.nblk == 1) && (meta == 8) && !fmt_ext[entry.fmt] &&
        (block == 512) && ((entry.meta_in_page + entry.blk_offset * 8) % 64 <= 56);
    if (side || meta == 0 || fmt_ext[entry.fmt]) begin
      entry.host_chunks = (block_lines + (fmt_ext[entry.fmt] ? meta_lines : 0) + spare + 7) / 8;
    end else if (entry.nblk == 1) begin
      entry.host_chunks = (block_lines + meta_lines + 2 + 7) / 8;
    end else begin
      entry.host_chunks = (block_lines + spare + 7) / 8 + (meta_lines + 1 + 7) / 8;
    end
    entry.media_chunks = block_lines / 8;
    case (entry.op)
      POP_WRITE: entry.need = entry.host_chunks;
      POP_READ: entry.need = entry.media_chunks;
      POP_COMPARE: entry.need = entry.host_chunks + entry.media_chunks;
      default: entry.need = 2 * entry.host_chunks + entry.media_chunks;
    endcase
  endfunction

  function automatic bit rnd(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  initial begin
    for (int ns = 0; ns < CFG.num_ns; ns++) begin
      int fmt;
      fmt = ns % NUM_FORMAT;
      ns_cfg[ns] = '0;
      ns_cfg[ns].valid = 1'b1;
      ns_cfg[ns].tenant = TENANT_W'(ns % 4);
      ns_cfg[ns].lba_4k = (fmt_block[fmt] == 4096);
      ns_cfg[ns].md_bytes = 7'(fmt_meta[fmt]);
      ns_cfg[ns].extended = fmt_ext[fmt];
    end
    for (int fmt = 0; fmt < NUM_FORMAT; fmt++) begin
      if (fmt_meta[fmt] != 0) begin
        ns_cfg[PI_NS_BASE+fmt].pi_type = 2'(1 + fmt % 3);
        ns_cfg[PI_NS_BASE+fmt].guard32 = (fmt_meta[fmt] == 64) && (fmt % 2 == 1);
      end
    end
    for (int tenant = 0; tenant < CFG.num_tenant; tenant++) begin
      tenant_cfg[tenant] = '0;
      tenant_cfg[tenant].credit_cap = 10'd512;
      tenant_cfg[tenant].slot_quota = 10'd16;
      tenant_cfg[tenant].read_cap = 20'd40960;
    end
  end

  // Protection fields of each piece's command, broadcast with its context
  typedef struct {
    logic [3:0] prinfo;
    logic [79:0] ilbrt;
    logic [15:0] app_tag;
    logic [15:0] app_mask;
    int ns;
    logic [63:0] slba;
    int blk_offset;
    bit is_write;
  } pi_model_t;

  pi_model_t pi_model[int];
  pi_model_t pi_write_model[int];
  pi_model_t shared_pi;
  bit pi_zero_prinfo = 0;
  // Send pieces to the PI namespace of their format, the Write of a CAW with PRACT when asked
  bit use_pi_ns = 0;
  bit write_pract = 0;

  // Draw the protection fields of a command
  function automatic pi_model_t new_pi_fields();
    pi_model_t entry;
    entry.prinfo = pi_zero_prinfo ? 4'h0 : 4'($urandom);
    entry.ilbrt  = {$urandom, $urandom, $urandom};
    // Put some tags just below a carry out of bit 39, where the offset add is split
    if ($urandom_range(0, 1) == 0) entry.ilbrt[39:3] = '1;
    entry.app_tag = 16'($urandom);
    entry.app_mask = 16'($urandom);
    entry.slba = 64'(lba_t'($urandom));
    return entry;
  endfunction

  // Tracker side: offer pieces
  task automatic prepare_piece(piece_op_e op, int fmt, int nblk, int blk_offset, output int tag);
    int data_span;
    int meta_span;
    bit is_write;
    piece_model_t entry;
    pi_model_t pi_entry;
    pi_model_t write_pi;
    while (tag_pool.size() == 0) @(posedge clk);
    tag = tag_pool.pop_front();
    is_write = (op != POP_READ);
    entry.is_write = is_write;
    entry.op = op;
    entry.fmt = fmt;
    entry.nblk = nblk;
    entry.blk_offset = blk_offset;
    entry.data_in_page = $urandom_range(PAGE - 1);
    entry.meta_in_page = $urandom_range(PAGE - 1);
    if (fixed_in_page >= 0) entry.data_in_page = fixed_in_page;
    data_span = (blk_offset + nblk) * unit_bytes(fmt) + entry.data_in_page;
    meta_span = (blk_offset + nblk) * fmt_meta[fmt] + entry.meta_in_page;
    for (int page = 0; page <= data_span / PAGE; page++) begin
      entry.data_pages.push_back(next_page);
      page_owner[next_page] = tag;
      next_page += 1 + $urandom_range(3);
    end
    for (int page = 0; page <= meta_span / PAGE; page++) begin
      entry.meta_pages.push_back(next_page);
      page_owner[next_page] = tag;
      next_page += 1 + $urandom_range(3);
    end
    // Pieces of one command share its host buffer, so their reads can merge
    if (shared_buffer) begin
      entry.data_in_page = 0;
      entry.meta_in_page = shared_meta_in_page;
      entry.data_pages   = shared_data_pages;
      entry.meta_pages   = shared_meta_pages;
    end
    // The write command of a CAW has its own host buffer
    entry.data2_in_page = $urandom_range(PAGE - 1);
    entry.meta2_in_page = $urandom_range(PAGE - 1);
    if (op == POP_CAW) begin
      for (int page = 0; page <= (blk_offset + nblk) * unit_bytes(fmt) / PAGE + 1; page++) begin
        entry.data2_pages.push_back(next_page);
        page_owner[next_page] = tag;
        next_page += 1 + $urandom_range(3);
      end
      for (int page = 0; page <= (blk_offset + nblk) * fmt_meta[fmt] / PAGE + 1; page++) begin
        entry.meta2_pages.push_back(next_page);
        page_owner[next_page] = tag;
        next_page += 1 + $urandom_range(3);
      end
    end
    entry.seg_err_data = -1;
    entry.seg_err_data2 = -1;
    entry.seg_err_meta = -1;
    entry.cut_data = 0;
    entry.cut_meta = 0;
    entry.walk_gap = 0;
    entry.resp_err = 0;
    entry.media_err_block = -1;
    entry.shared = shared_buffer;
    entry.expect_status = STATUS_SUCCESS;
    entry.ns = use_pi_ns ? PI_NS_BASE + fmt : fmt;
    entry.strip = (op == POP_CAW) && use_pi_ns && write_pract &&
        (fmt_meta[fmt] == (ns_cfg[entry.ns].guard32 ? 16 : 8));
    if (inject_errors && (op != POP_ZEROES_PI) && rnd(30)) begin
      case ($urandom_range(
          2
      ))
        0: begin
          entry.seg_err_data  = 0;
          entry.expect_status = make_status(SCT_GENERIC, SC_PRP_OFFSET, 1'b1);
        end
        1: begin
          if (is_write) begin
            entry.resp_err = 1;
            entry.expect_status = make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
          end else begin
            entry.media_err_block = $urandom_range(nblk - 1);
          end
        end
        default: begin
          if (!fmt_ext[fmt] && fmt_meta[fmt] != 0) begin
            entry.seg_err_meta  = 0;
            entry.expect_status = make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
          end
        end
      endcase
    end
    if (inject_errors && op == POP_CAW && entry.expect_status == STATUS_SUCCESS && rnd(30)) begin
      entry.seg_err_data2 = 0;
      entry.expect_status = make_status(SCT_GENERIC, SC_PRP_OFFSET, 1'b1);
    end
    entry.granted = 0;
    entry.host_landed = 0;
    entry.compare_seen = 0;
    entry.compare_passed = 0;
    // Make some compares miss at a chosen block
    entry.diff_block = (op inside {POP_COMPARE, POP_CAW} && rnd(40)) ? $urandom_range(nblk - 1) :
        -1;
    entry.stream_done = 0;
    entry.event_seen = 0;
    size_piece(entry);
    entry.epoch = ++epoch_count;
    model[tag]  = entry;

    // Pieces of one command share its protection fields, and each piece has its own LBA
    pi_entry = entry.shared ? shared_pi : new_pi_fields();
    pi_entry.slba = 64'(lba_t'($urandom));
    pi_entry.ns = entry.ns;
    pi_entry.blk_offset = blk_offset;
    pi_entry.is_write = (op == POP_WRITE) || (op == POP_ZEROES_PI);
    // Compare refuses PRACT, and a zero piece exists only with it
    if (use_pi_ns && op inside {POP_COMPARE, POP_CAW}) pi_entry.prinfo[3] = 1'b0;
    if (op == POP_ZEROES_PI) pi_entry.prinfo[3] = 1'b1;
    pi_model[tag] = pi_entry;

    // Broadcast the command context of the piece's slot, as decode does before any piece
    ctx_send = '0;
    ctx_send.slot = slot_t'(entry.shared ? SHARED_SLOT : tag);
    // Only the PI namespaces need the namespace in the context, for the strip flag of each slot
    if (use_pi_ns) ctx_send.ns = ns_t'(entry.ns);
    ctx_send.prp1 = addr_t'(data_addr(tag, 0));
    ctx_send.mptr = addr_t'(meta_addr(tag, 0));
    ctx_send.prinfo = pi_entry.prinfo;
    ctx_send.cdw14 = pi_entry.ilbrt[31:0];
    ctx_send.cdw2 = {16'($urandom), pi_entry.ilbrt[79:64]};
    ctx_send.cdw3 = pi_entry.ilbrt[63:32];
    ctx_send.cdw15 = {pi_entry.app_mask, pi_entry.app_tag};
    ctx_send_valid = 1'b1;
    @(posedge clk);
    if (op == POP_CAW) begin
      // Give the Write of the pair protection fields of its own, which reach only the write stream
      write_pi = new_pi_fields();
      write_pi.prinfo[3] = write_pract;
      write_pi.slba = pi_entry.slba;
      write_pi.ns = entry.ns;
      write_pi.blk_offset = blk_offset;
      write_pi.is_write = 1'b1;
      pi_write_model[tag] = write_pi;
      ctx_send.slot = slot_t'(tag + SECOND_SLOT);
      ctx_send.prp1 = addr_t'(data2_addr(tag, 0));
      ctx_send.mptr = addr_t'(meta2_addr(tag, 0));
      ctx_send.prinfo = write_pi.prinfo;
      ctx_send.cdw14 = write_pi.ilbrt[31:0];
      ctx_send.cdw2 = {16'($urandom), write_pi.ilbrt[79:64]};
      ctx_send.cdw3 = write_pi.ilbrt[63:32];
      ctx_send.cdw15 = {write_pi.app_mask, write_pi.app_tag};
      @(posedge clk);
    end
    ctx_send_valid = 1'b0;
  endtask

  // Present one piece and keep the valid up when the next is ready, as the tracker does
  task automatic offer_piece(int tag, bit keep_valid);
    piece_send.tag = tag_t'(tag);
    piece_send.slot = slot_t'(model[tag].shared ? SHARED_SLOT : tag);
    piece_send.second_slot = slot_t'(model[tag].op == POP_CAW ? tag + SECOND_SLOT : tag);
    piece_send.ns = ns_t'(model[tag].ns);
    piece_send.tenant = tenant_t'(model[tag].fmt % 4);
    piece_send.op = model[tag].op;
    piece_send.slba = lba_t'(pi_model[tag].slba);
    piece_send.nblk = blkcnt_t'(model[tag].nblk);
    piece_send.blk_offset = blkcnt_t'(model[tag].blk_offset);
    piece_send.last = 1'b1;
    piece_send_valid = 1'b1;
    @(posedge clk);
    while (!piece_ready) @(posedge clk);
    if (!keep_valid) piece_send_valid = 1'b0;
    granted_at[tag] = cycle_count;
    granted_tenant[tag] = model[tag].fmt % 4;
    pieces_sent++;
  endtask

  // Check that each tenant's pieces are granted in the order they were offered, and count the
  // grants that passed an older piece of another tenant
  int offered_by_tenant[int][$];
  int offered_order[$];
  int grants_passed = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.grant_valid) begin
      int tenant;
      int tag;
      tenant = int'(u_dut.u_grant.granted.tenant);
      tag = int'(u_dut.u_grant.granted.tag);
      if (!offered_by_tenant.exists(tenant) || offered_by_tenant[tenant].size() == 0) begin
        $error("grant of tag %0d of tenant %0d, which offered nothing", tag, tenant);
        errors++;
      end else begin
        if (offered_by_tenant[tenant][0] != tag) begin
          $error("tenant %0d granted tag %0d ahead of its older tag %0d", tenant, tag,
                 offered_by_tenant[tenant][0]);
          errors++;
        end
        void'(offered_by_tenant[tenant].pop_front());
      end
      foreach (offered_order[index]) begin
        if (offered_order[index] == tag) begin
          if (index != 0) grants_passed++;
          offered_order.delete(index);
          break;
        end
      end
    end
    if (rst_n && piece_valid && piece_ready && piece.op != POP_ZEROES_PI) begin
      offered_by_tenant[int'(piece.tenant)].push_back(int'(piece.tag));
      offered_order.push_back(int'(piece.tag));
    end
  end

  // Send a Read's media blocks once its credit is reported, as the tracker would
  int credits_seen = 0;

  always @(posedge clk) begin
    if (rst_n && credit_valid) begin
      credits_seen++;
      if (!u_dut.grant_valid || credit.tag != u_dut.u_grant.granted.tag) begin
        $error("credit report of tag %0d outside its grant", credit.tag);
        errors++;
      end
      if (credit.op == POP_READ) start_media_read(int'(credit.tag));
    end
  end

  // Send a read whose segments are cut at fixed sizes, with a failed data or metadata segment
  task automatic send_long(int fmt, int nblk, int blk_offset, int cut_data, int cut_meta, int err_data,
                           int err_meta, int err_block = -1, int walk_gap = 0);
    int tag;
    prepare_piece(POP_READ, fmt, nblk, blk_offset, tag);
    model[tag].media_err_block = err_block;
    model[tag].walk_gap = walk_gap;
    model[tag].cut_data = cut_data;
    model[tag].cut_meta = cut_meta;
    model[tag].seg_err_data = err_data;
    model[tag].seg_err_meta = err_meta;
    if (err_data >= 0) begin
      model[tag].expect_status = make_status(SCT_GENERIC, SC_PRP_OFFSET, 1'b1);
    end else if (err_meta >= 0) begin
      model[tag].expect_status = make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
    end
    offer_piece(tag, 1'b0);
  endtask

  task automatic send_op(piece_op_e op, int fmt, int nblk, int blk_offset);
    int tag;
    prepare_piece(op, fmt, nblk, blk_offset, tag);
    offer_piece(tag, 1'b0);
  endtask

  task automatic send_piece(bit is_write, int fmt, int nblk, int blk_offset);
    send_op(is_write ? POP_WRITE : POP_READ, fmt, nblk, blk_offset);
  endtask

  // Walker stub: split each request at host pages
  seg_req_t walk_queue[$];

  always @(posedge clk) begin
    if (seg_req_valid && seg_req_ready) begin
      walk_queue.push_back(seg_req);
    end
    seg_req_ready <= rnd(ready_percent);
  end

  initial begin
    forever begin
      seg_req_t request;
      int tag;
      bit second;
      int done_bytes;
      int index;
      @(posedge clk);
      if (walk_queue.size() == 0) continue;
      request = walk_queue.pop_front();
      tag = int'(request.tag);
      second = model[tag].op == POP_CAW && int'(request.slot) == tag + SECOND_SLOT;
      done_bytes = 0;
      index = 0;
      while (done_bytes < int'(request.length)) begin
        longint addr;
        int chunk;
        bit fail;
        if (second) begin
          addr = request.is_meta ? meta2_addr(tag, int'(request.offset) + done_bytes) :
              data2_addr(tag, int'(request.offset) + done_bytes);
        end else begin
          addr = request.is_meta ? meta_addr(tag, int'(request.offset) + done_bytes) :
              data_addr(tag, int'(request.offset) + done_bytes);
        end
        chunk = PAGE - int'(addr % PAGE);
        if (chunk > int'(request.length) - done_bytes) chunk = int'(request.length) - done_bytes;
        // Cut the segments of a piece that asks for it at a fixed size too
        begin
          int cut;
          cut = request.is_meta ? model[tag].cut_meta : model[tag].cut_data;
          if (cut > 0 && chunk > cut) chunk = cut;
        end
        if (second) begin
          fail = !request.is_meta && (model[tag].seg_err_data2 == index);
        end else begin
          fail = request.is_meta ? (model[tag].seg_err_meta == index) :
                                   (model[tag].seg_err_data == index);
        end
        while (!rnd(ready_percent)) @(posedge clk);
        repeat (model[tag].walk_gap) @(posedge clk);
        seg_send.tag = request.tag;
        seg_send.addr = addr_t'(addr);
        seg_send.length = SEG_LEN_W'(chunk);
        seg_send.err = fail;
        seg_send.last = fail || (done_bytes + chunk == int'(request.length));
        seg_send.status = fail ?
            (request.is_meta ? make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0) :
             make_status(SCT_GENERIC, SC_PRP_OFFSET, 1'b1)) : STATUS_SUCCESS;
        seg_send_valid = 1'b1;
        @(posedge clk);
        while (!seg_ready) @(posedge clk);
        seg_send_valid = 1'b0;
        if (fail) break;
        done_bytes += chunk;
        index++;
      end
    end
  end

  // Host reads answered out of order across reads
  typedef struct {
    hrd_req_t request;
    int next_beat;
    int issued;
  } host_read_t;

  // Answer the reads of one tenant no sooner than this many cycles after their request
  int slow_tenant = -1;
  int slow_cycles = 0;

  host_read_t host_reads[$];

  function automatic bit overlaps(longint start, int length, longint low, longint high);
    return (start < high) && (start + length > low);
  endfunction

  // Fail every shared-buffer write piece with bytes in a read that meets a bad line
  function automatic void fail_read_pieces(hrd_req_t request);
    longint low;
    longint high;
    bit hit;
    bit is_meta;
    int served;
    low  = longint'(request.addr);
    high = (low & ~64'd63) + (longint'(request.len) + 1) * 64;
    hit  = 0;
    for (longint line = low >> 6; line < high >> 6; line++) begin
      if (bad_line.exists(line)) hit = 1;
    end
    if (!hit) return;
    served = 0;
    foreach (model[tag]) begin
      int fmt;
      int unit;
      fmt  = model[tag].fmt;
      unit = unit_bytes(fmt);
      if (model[tag].is_write && model[tag].shared && (overlaps(
              data_addr(tag, model[tag].blk_offset * unit), model[tag].nblk * unit, low, high
          ) || (!fmt_ext[fmt] && fmt_meta[fmt] != 0 && overlaps(
              meta_addr(
                  tag, model[tag].blk_offset * fmt_meta[fmt]
              ),
              model[tag].nblk * fmt_meta[fmt],
              low,
              high
          )))) begin
        model[tag].expect_status = make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
        served++;
      end
    end
    is_meta = (shared_meta_pages.size() != 0) && (low / PAGE == longint'(shared_meta_pages[0]));
    if (is_meta) begin
      bad_meta_reads++;
      if (served > 1) merged_meta_fails++;
    end else begin
      bad_data_reads++;
      if (request.len > 7) merged_data_fails++;
    end
  endfunction

  // Host read bytes in flight by tenant, from the request to the last beat sent
  // Only the tenant caps are checked here. Host-in leaves the global cap to the host read port,
  // which this bench leaves out.
  int read_flight[CFG.num_tenant];
  int read_cap_checks = 0;

  always @(posedge clk) begin
    if (hrd_valid && hrd_ready) begin
      int tenant;
      int bytes;
      tenant = int'(hrd.tenant);
      bytes  = (int'(hrd.len) + 1) * 64;
      read_cap_checks++;
      if (read_flight[tenant] != 0 && read_flight[tenant] + bytes > int'(tenant_cfg[tenant].read_cap)) begin
        $error("tenant %0d read of %0d bytes issued with %0d in flight over its cap of %0d", tenant,
               bytes, read_flight[tenant], tenant_cfg[tenant].read_cap);
        errors++;
      end
      read_flight[tenant] += bytes;
    end
  end

  always @(posedge clk) begin
    if (hrd_valid && hrd_ready) begin
      host_read_t entry;
      fail_read_pieces(hrd);
      entry.request   = hrd;
      entry.next_beat = 0;
      entry.issued    = cycle_count;
      host_reads.push_back(entry);
      if (int'(hrd.addr % PAGE) + (int'(hrd.len) + 1) * 64 > PAGE + 63) begin
        $error("host read crosses a page: addr %h len %0d", hrd.addr, hrd.len);
        errors++;
      end
    end
    hrd_ready <= rnd(ready_percent);
  end

  initial begin
    forever begin
      @(posedge clk);
      if (hrd_beat_valid && !hrd_beat_ready) continue;
      hrd_beat_valid <= 1'b0;
      if (host_reads.size() != 0 && rnd(busy_mode ? 100 : ready_percent)) begin
        int pick;
        longint line_addr;
        pick = $urandom_range(host_reads.size() - 1);
        if (slow_tenant >= 0) begin
          int due[$];
          foreach (host_reads[index]) begin
            if (int'(host_reads[index].request.tenant) != slow_tenant ||
                cycle_count - host_reads[index].issued >= slow_cycles) begin
              due.push_back(index);
            end
          end
          if (due.size() == 0) continue;
          pick = due[pick % due.size()];
        end
        line_addr = (longint'(host_reads[pick].request.addr) & ~64'd63) +
            64 * host_reads[pick].next_beat;
        for (int lane = 0; lane < 64; lane++) begin
          hrd_beat.data[lane*8+:8] <= host_byte(line_addr + lane);
        end
        hrd_beat.ctag <= host_reads[pick].request.ctag;
        hrd_beat.beat <= AXI_LEN_W'(host_reads[pick].next_beat);
        hrd_beat.last <= (host_reads[pick].next_beat == int'(host_reads[pick].request.len));
        hrd_beat.resp <= ((page_owner.exists(
            int'(line_addr / PAGE)
        ) && model[page_owner[int'(line_addr/PAGE)]].resp_err) || bad_line.exists(
            line_addr >> 6
        )) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        hrd_beat_valid <= 1'b1;
        host_reads[pick].next_beat++;
        if (host_reads[pick].next_beat > int'(host_reads[pick].request.len)) begin
          read_flight[int'(host_reads[pick].request.tenant)] -=
              (int'(host_reads[pick].request.len) + 1) * 64;
          host_reads.delete(pick);
        end
      end
    end
  end

  // Media read stub: packets of all pieces in random order
  typedef struct {
    int tag;
    int block;
  } packet_t;

  packet_t packets[$];

  int media_blocks_left[int];

  // Media-format image of a compare piece's host compare data, which the media returns
  function automatic void compare_image(input int tag, input int block, input int beat,
                                        output logic [HDATA_W-1:0] data,
                                        output logic [META_W-1:0] meta);
    int fmt = model[tag].fmt;
    int beats = fmt_block[fmt] / 64;
    int base = (model[tag].blk_offset + block) * unit_bytes(fmt);
    for (int lane = 0; lane < 64; lane++) begin
      data[lane*8+:8] = host_byte(data_addr(tag, base + beat * 64 + lane));
    end
    for (int lane = 0; lane < 8; lane++) begin
      int meta_index = fmt_meta[fmt] - (beats - beat) * 8 + lane;
      if (meta_index < 0) begin
        meta[lane*8+:8] = 8'h00;
      end else if (fmt_ext[fmt]) begin
        meta[lane*8+:8] = host_byte(data_addr(tag, base + fmt_block[fmt] + meta_index));
      end else begin
        meta[lane*8+:8] =
            host_byte(meta_addr(tag, (model[tag].blk_offset + block) * fmt_meta[fmt] + meta_index));
      end
    end
  endfunction

  // Copy of the media outcome of each compare read, as the media port sends it to the engine
  int compare_outcomes[$];

  initial begin
    forever begin
      int tag;
      @(posedge clk);
      if (compare_outcomes.size() == 0) continue;
      tag = compare_outcomes.pop_front();
      cmp_media_evt.tag <= tag_t'(tag);
      cmp_media_evt.kind <= PEV_MEDIA_DONE;
      cmp_media_evt.status <= STATUS_SUCCESS;
      cmp_media_evt.blk <= '0;
      cmp_media_valid <= 1'b1;
      @(posedge clk);
      while (!cmp_media_ready) @(posedge clk);
      cmp_media_valid <= 1'b0;
    end
  end

  task automatic start_media_read(int tag);
    media_blocks_left[tag] = model[tag].nblk;
    for (int block = 0; block < model[tag].nblk; block++) begin
      packet_t entry;
      entry.tag   = tag;
      entry.block = block;
      if (busy_mode) begin
        packets.push_back(entry);
      end else begin
        packets.insert($urandom_range(packets.size()), entry);
      end
    end
  endtask

  int media_beats_left[int];

  initial begin
    forever begin
      packet_t entry;
      int fmt;
      int beats;
      @(posedge clk);
      if (packets.size() == 0) continue;
      entry = packets.pop_front();
      fmt   = model[entry.tag].fmt;
      beats = fmt_block[fmt] / 64;
      for (int beat = 0; beat < beats; beat++) begin
        while (!rnd(busy_mode ? 100 : ready_percent)) @(posedge clk);
        if (model[entry.tag].op == POP_READ) begin
          for (int lane = 0; lane < 64; lane++) begin
            mbeat_send.data[lane*8+:8] =
                media_byte(model[entry.tag].epoch, entry.block, beat * 64 + lane);
          end
          for (int lane = 0; lane < 8; lane++) begin
            mbeat_send.meta[lane*8+:8] = ((beats - beat) * 8 <= fmt_meta[fmt]) ?
                media_byte(model[entry.tag].epoch, entry.block,
                           8192 + fmt_meta[fmt] - (beats - beat) * 8 + lane) : 8'h00;
          end
        end else begin
          logic [HDATA_W-1:0] data;
          logic [ META_W-1:0] meta;
          compare_image(entry.tag, entry.block, beat, data, meta);
          if (entry.block == model[entry.tag].diff_block && beat == 0) data[7:0] = ~data[7:0];
          mbeat_send.data = data;
          mbeat_send.meta = meta;
        end
        mbeat_send.tag = tag_t'(entry.tag);
        mbeat_send.blk_idx = NLB_W'(entry.block);
        mbeat_send.err = (entry.block == model[entry.tag].media_err_block);
        mbeat_send.last = (beat == beats - 1);
        mbeat_send_valid = 1'b1;
        @(posedge clk);
        while (!mbeat_ready) @(posedge clk);
        mbeat_send_valid = 1'b0;
      end
      if (model[entry.tag].op != POP_READ) begin
        media_blocks_left[entry.tag]--;
        if (media_blocks_left[entry.tag] == 0) begin
          compare_outcomes.push_back(entry.tag);
        end
      end
    end
  end

  // Host writes checked against the expected host image
  byte expect_byte[longint];
  bit expect_known[longint];
  int expect_tag[longint];
  bit written[longint];
  hwr_req_t write_bursts[$];
  int write_beat = 0;

  task automatic expect_read_piece(int tag);
    int fmt;
    int block_bytes;
    int meta_bytes;
    int good_blocks;
    fmt = model[tag].fmt;
    block_bytes = fmt_block[fmt];
    meta_bytes = fmt_meta[fmt];
    good_blocks = (model[tag].media_err_block >= 0) ? model[tag].media_err_block : model[tag].nblk;
    for (int block = 0; block < model[tag].nblk; block++) begin
      int base;
      base = (model[tag].blk_offset + block) * unit_bytes(fmt);
      for (int index = 0; index < block_bytes + (fmt_ext[fmt] ? meta_bytes : 0); index++) begin
        longint addr;
        byte value;
        addr = data_addr(tag, base + index);
        value = (index < block_bytes) ? media_byte(model[tag].epoch, block, index) :
            media_byte(model[tag].epoch, block, 8192 + index - block_bytes);
        expect_byte[addr] = value;
        expect_known[addr] = (block < good_blocks);
        expect_tag[addr] = tag;
      end
      if (!fmt_ext[fmt]) begin
        for (int index = 0; index < meta_bytes; index++) begin
          longint addr;
          addr = meta_addr(tag, (model[tag].blk_offset + block) * meta_bytes + index);
          expect_byte[addr] = media_byte(model[tag].epoch, block, 8192 + index);
          expect_known[addr] = (block < good_blocks);
          expect_tag[addr] = tag;
        end
      end
    end
  endtask

  task automatic check_read_piece(int tag);
    longint addrs[$];
    foreach (expect_tag[addr]) begin
      if (expect_tag[addr] == tag) addrs.push_back(addr);
    end
    foreach (addrs[index]) begin
      longint addr;
      addr = addrs[index];
      if (expect_known[addr] && model[tag].seg_err_data < 0 && model[tag].seg_err_meta < 0 &&
          !written.exists(
              addr
          )) begin
        $error("tag %0d: host byte %h never written", tag, addr);
        errors++;
        break;
      end
    end
    foreach (addrs[index]) begin
      expect_byte.delete(addrs[index]);
      expect_known.delete(addrs[index]);
      expect_tag.delete(addrs[index]);
      written.delete(addrs[index]);
    end
  endtask

  always @(posedge clk) begin
    if (hwr_valid && hwr_ready) begin
      write_bursts.push_back(hwr);
      if (int'(hwr.addr % PAGE) / 64 + int'(hwr.len) >= PAGE / 64) begin
        $error("host write crosses a page: addr %h len %0d", hwr.addr, hwr.len);
        errors++;
      end
    end
    if (hwr_beat_valid && hwr_beat_ready) begin
      longint line_addr;
      if (write_bursts.size() == 0) begin
        $error("write beat before its address");
        errors++;
      end else begin
        line_addr = (longint'(write_bursts[0].addr) & ~64'd63) + 64 * write_beat;
        if (write_beat == 0 && hwr_beat.strb[write_bursts[0].addr[5:0]] !== 1'b1) begin
          $error("first strobe does not match the burst address %h", write_bursts[0].addr);
          errors++;
        end
        for (int lane = 0; lane < 64; lane++) begin
          if (hwr_beat.strb[lane]) begin
            longint addr;
            addr = line_addr + lane;
            if (!expect_byte.exists(addr)) begin
              if (errors < 20) $error("host write outside any transfer at %h", addr);
              errors++;
            end else if (expect_known[addr] && expect_byte[addr] !== hwr_beat.data[lane*8+:8]) begin
              if (errors < 20) begin
                $error("tag %0d: host byte %h is %h, expected %h", expect_tag[addr], addr,
                       hwr_beat.data[lane*8+:8], expect_byte[addr]);
              end
              errors++;
            end else begin
              written[addr] = 1'b1;
            end
          end
        end
        if (hwr_beat.last !== (write_beat == int'(write_bursts[0].len))) begin
          $error("write last flag wrong at beat %0d of %0d", write_beat, write_bursts[0].len);
          errors++;
        end
        if (hwr_beat.last) begin
          void'(write_bursts.pop_front());
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end
    end
    hwr_ready <= rnd(ready_percent);
    hwr_beat_ready <= rnd(busy_mode ? 100 : ready_percent);
  end

  // Metadata of a block written with generated PI, from the reference model: zero ahead of the PI,
  // then the Guard over the data and that zero metadata, the application tag and reference tag
  function automatic pi_byte_q_t generated_meta(pi_model_t fields, int block, pi_byte_q_t data);
    ns_cfg_t cfg;
    pi_byte_q_t meta;
    pi_fields_t pi;
    cfg = ns_cfg[fields.ns];
    for (int i = 0; i < int'(cfg.md_bytes); i++) meta.push_back(8'h00);
    pi.guard = pi_guard(data, meta, cfg.guard32);
    pi.app_tag = fields.app_tag;
    case (cfg.pi_type)
      1: pi.ref_tag = 80'(fields.slba) + 80'(block);
      2: pi.ref_tag = fields.ilbrt + 80'(fields.blk_offset) + 80'(block);
      default: pi.ref_tag = fields.ilbrt;
    endcase
    pi_pack(meta, pi, cfg.guard32);
    return meta;
  endfunction

  // Block image of a zero piece or of the write half of a CAW whose Write strips the PI
  pi_byte_q_t pi_block_meta;
  int pi_block_tag = -1;
  int pi_block_index = -1;

  function automatic void pi_block_image(int tag, int block);
    pi_byte_q_t data;
    int fmt;
    fmt = model[tag].fmt;
    for (int i = 0; i < fmt_block[fmt]; i++) begin
      data.push_back((model[tag].op == POP_ZEROES_PI) ? 8'h00 :
                     host_byte(data2_addr(tag, block * fmt_block[fmt] + i)));
    end
    if (model[tag].op == POP_ZEROES_PI) begin
      pi_block_meta = generated_meta(pi_model[tag], block, data);
    end else begin
      pi_block_meta = generated_meta(pi_write_model[tag], block, data);
    end
    pi_block_tag = tag;
    pi_block_index = block;
  endfunction

  int zero_beats_checked = 0;
  int strip_beats_checked = 0;

  // Media write stream checked against the host buffer
  bit go_hold = 0;
  int go_queue[$];
  int stream_queue[$];
  int stream_beat = 0;

  always @(posedge clk) begin
    if (wr_go_valid && wr_go_ready) begin
      stream_queue.push_back(int'(wr_go_tag));
    end
    if (!wr_go_valid || wr_go_ready) begin
      wr_go_valid <= 1'b0;
      if (go_queue.size() != 0 && !go_hold && rnd(50)) begin
        wr_go_tag   <= tag_t'(go_queue[0]);
        wr_go_valid <= 1'b1;
        void'(go_queue.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    if (med_wr_tvalid && med_wr_tready) begin
      if (stream_queue.size() == 0) begin
        $error("media write beat without write go");
        errors++;
      end else begin
        int tag;
        int fmt;
        int beats;
        int block;
        int beat;
        int base;
        logic [HDATA_W-1:0] want_data;
        logic [META_W-1:0] want_meta;
        int meta_index;
        bit caw;
        tag   = stream_queue[0];
        caw   = (model[tag].op == POP_CAW);
        fmt   = model[tag].fmt;
        beats = fmt_block[fmt] / 64;
        block = stream_beat / beats;
        beat  = stream_beat % beats;
        base  = (model[tag].blk_offset + block) * unit_bytes(fmt);
        // A CAW sends the write command's data, never the compare data
        for (int lane = 0; lane < 64; lane++) begin
          want_data[lane*8+:8] = host_byte(caw ? data2_addr(tag, base + beat * 64 + lane) :
                                                 data_addr(tag, base + beat * 64 + lane));
        end
        for (int lane = 0; lane < 8; lane++) begin
          // Metadata rides the last beats of the block
          meta_index = fmt_meta[fmt] - (beats - beat) * 8 + lane;
          if (meta_index < 0) begin
            want_meta[lane*8+:8] = 8'h00;
          end else if (fmt_ext[fmt]) begin
            want_meta[lane*8+:8] = host_byte(
                caw ? data2_addr(tag, base + fmt_block[fmt] + meta_index) :
                      data_addr(tag, base + fmt_block[fmt] + meta_index));
          end else begin
            want_meta[lane*8+:8] = host_byte(
                caw ? meta2_addr(tag, (model[tag].blk_offset + block) * fmt_meta[fmt] + meta_index) :
                      meta_addr(tag, (model[tag].blk_offset + block) * fmt_meta[fmt] + meta_index));
          end
        end
        // Zero pieces and stripped write halves carry data of their own and generated PI
        if (model[tag].op == POP_ZEROES_PI || model[tag].strip) begin
          if (pi_block_tag != tag || pi_block_index != block) pi_block_image(tag, block);
          for (int lane = 0; lane < 64; lane++) begin
            want_data[lane*8+:8] = (model[tag].op == POP_ZEROES_PI) ? 8'h00 :
                host_byte(data2_addr(tag, block * fmt_block[fmt] + beat * 64 + lane));
          end
          for (int lane = 0; lane < 8; lane++) begin
            meta_index = pi_block_meta.size() - (beats - beat) * 8 + lane;
            want_meta[lane*8+:8] = (meta_index < 0) ? 8'h00 : pi_block_meta[meta_index];
          end
          if (model[tag].op == POP_ZEROES_PI) zero_beats_checked++;
          else strip_beats_checked++;
        end
        if (med_wr_tdata !== want_data || med_wr_tmeta !== want_meta) begin
          if (errors < 20) begin
            $error(
                "tag %0d fmt %0d block %0d beat %0d: media write data mismatch (data %h want %h, meta %h want %h)",
                tag, fmt, block, beat, med_wr_tdata[63:0], want_data[63:0], med_wr_tmeta, want_meta);
          end
          errors++;
        end
        if (med_wr_tid !== tag_t'(tag) || med_wr_tuser_abort !== 1'b0) begin
          $error("media write id %0d, expected %0d", med_wr_tid, tag);
          errors++;
        end
        if (med_wr_tlast !== (stream_beat == model[tag].nblk * beats - 1)) begin
          $error("tag %0d: media write last wrong at beat %0d", tag, stream_beat);
          errors++;
        end
        stream_beat++;
        if (stream_beat == model[tag].nblk * beats) begin
          stream_beat = 0;
          pi_block_tag = -1;
          void'(stream_queue.pop_front());
          if (caw) begin
            model[tag].stream_done = 1;
            try_finish_compare(tag);
          end else begin
            finish_streamed(tag);
          end
        end
      end
    end
    med_wr_tready <= rnd(busy_mode ? 100 : ready_percent);
  end

  task automatic finish_piece(int tag);
    model.delete(tag);
    tag_pool.push_back(tag);
    pieces_done++;
  endtask

  // Keep a streamed write's tag until its sent event leaves
  bit sent_wait[int];

  task automatic finish_streamed(int tag);
    model.delete(tag);
    sent_wait[tag] = 1'b1;
    pieces_done++;
  endtask

  // Events from the data mover
  always @(posedge clk) begin
    if (evt_valid && evt_ready) begin
      int tag;
      tag = int'(evt.tag);
      if (evt.kind == PEV_WR_SENT) begin
        if (!sent_wait.exists(tag)) begin
          $error("sent event for tag %0d, which is not streamed", tag);
          errors++;
        end else begin
          sent_wait.delete(tag);
          tag_pool.push_back(tag);
        end
      end else if (!model.exists(tag)) begin
        $error("event for unknown tag %0d", tag);
        errors++;
      end else if (evt.kind == PEV_CMP_DONE) begin
        check_compare_done(tag);
      end else if (model[tag].is_write) begin
        if (evt.kind !== PEV_WR_LANDED || evt.status !== model[tag].expect_status) begin
          $error("tag %0d: write event kind %0d status %h, expected landed %h", tag, evt.kind,
                 evt.status, model[tag].expect_status);
          errors++;
        end
        if (!(model[tag].op inside {POP_WRITE, POP_ZEROES_PI})) begin
          model[tag].event_seen = 1;
          try_finish_compare(tag);
        end else if (evt.status == STATUS_SUCCESS) begin
          go_queue.push_back(tag);
        end else begin
          finish_piece(tag);
        end
      end else begin
        if (evt.kind !== PEV_HOST_DONE || evt.status !== model[tag].expect_status) begin
          $error("tag %0d: read event kind %0d status %h, expected host done %h", tag, evt.kind,
                 evt.status, model[tag].expect_status);
          errors++;
        end
        check_read_piece(tag);
        finish_piece(tag);
      end
    end
    evt_ready <= rnd(busy_mode ? 100 : ready_percent);
  end

  // Protection settings: check the settings sent out against each piece's command context
  int pi_sets_checked = 0;
  int wr_sent_checked = 0;

  // Expected settings, written out field by field from the command fields
  function automatic pi_ctl_t pi_expect(pi_model_t entry);
    pi_ctl_t want;
    ns_cfg_t cfg;
    cfg = ns_cfg[entry.ns];
    want = '0;
    want.pi_type = cfg.pi_type;
    want.guard32 = cfg.guard32;
    want.lba_4k = cfg.lba_4k;
    want.md_bytes = cfg.md_bytes;
    want.app_tag = entry.app_tag;
    want.app_mask = entry.app_mask;
    want.chk_guard = entry.prinfo[2];
    want.chk_app = entry.prinfo[1];
    want.chk_ref = entry.prinfo[0] && cfg.pi_type != 3;
    case (cfg.pi_type)
      1: want.ref_tag = 80'(entry.slba);
      2: want.ref_tag = entry.ilbrt + 80'(entry.blk_offset);
      default: want.ref_tag = entry.ilbrt;
    endcase
    if (cfg.pi_type == 0) want.mode = PI_PASS;
    else if (entry.is_write && entry.prinfo[3]) want.mode = PI_INSERT;
    else if (entry.prinfo[2:0] != 0) want.mode = PI_CHECK;
    else want.mode = PI_PASS;
    return want;
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.pi_set_valid) begin
      int tag;
      tag = int'(u_dut.pi_set_tag);
      if (!pi_model.exists(tag)) begin
        $error("protection settings for tag %0d without a piece", tag);
        errors++;
      end else if (u_dut.pi_set_ctl !== pi_expect(pi_model[tag])) begin
        $error("tag %0d: protection settings %h, expected %h", tag, u_dut.pi_set_ctl, pi_expect(
               pi_model[tag]));
        errors++;
      end
      pi_sets_checked++;
    end
  end

  // Every write piece reports that it was sent, after its last beat and without an abort
  int wr_last_tags[$];

  always @(posedge clk) begin
    if (rst_n && med_wr_tvalid && med_wr_tready && med_wr_tlast) begin
      wr_last_tags.push_back(int'(med_wr_tid));
      if (med_wr_tuser_abort !== 1'b0) begin
        $error("tag %0d: write piece aborted without a protection error", int'(med_wr_tid));
        errors++;
      end
    end
    if (rst_n && u_dut.mout_sent_valid && u_dut.mout_sent_ready) begin
      if (wr_last_tags.size() == 0) begin
        $error("sent event for tag %0d before its last beat", int'(u_dut.mout_sent.tag));
        errors++;
      end else begin
        int want_tag;
        want_tag = wr_last_tags.pop_front();
        if (int'(u_dut.mout_sent.tag) != want_tag || u_dut.mout_sent.kind !== PEV_WR_SENT ||
            u_dut.mout_sent.status !== STATUS_SUCCESS || u_dut.mout_sent.blk !== '0) begin
          $error("sent event tag %0d kind %0d status %h, expected tag %0d sent with success",
                 int'(u_dut.mout_sent.tag), u_dut.mout_sent.kind, u_dut.mout_sent.status, want_tag);
          errors++;
        end
      end
      wr_sent_checked++;
    end
  end

  // Read pieces register their expected host image when sent
  always @(posedge clk) begin
    if (piece_valid && piece_ready && piece.op == POP_READ) begin
      expect_read_piece(int'(piece.tag));
    end
  end


  // Credit scoreboard: every grant against the model's chunk count, the buffer and the tenant cap
  localparam int NUM_CHUNK = 512;
  localparam int NUM_VCHUNK = 1024;
  int held_total = 0;
  int held_tenant[4] = '{0, 0, 0, 0};
  int held_peak[4] = '{0, 0, 0, 0};
  int next_vbase = 0;
  // Holder of each virtual chunk, as its tag plus one
  int vchunk_owner[NUM_VCHUNK];
  int grant_cycles[$];
  int grant_cycle_of[int];
  int grants_seen = 0;
  int clock_count = 0;

  always @(posedge clk) begin
    clock_count++;
    if (rst_n) begin
      for (int source = 0; source < 4; source++) begin
        if (u_dut.free_valid[source] && u_dut.free_ready[source] && u_dut.free_count[source] != 0) begin
          int tenant;
          int count;
          tenant = int'(u_dut.free_tenant[source]);
          count  = int'(u_dut.free_count[source]);
          if (count > held_tenant[tenant]) begin
            $error("source %0d frees %0d chunks of tenant %0d, which holds %0d", source, count, tenant,
                   held_tenant[tenant]);
            errors++;
          end
          held_tenant[tenant] -= count;
          held_total -= count;
          for (int index = 0; index < count; index++) begin
            int vchunk;
            vchunk = (int'(u_dut.free_start[source]) + index) % NUM_VCHUNK;
            if (vchunk_owner[vchunk] == 0) begin
              $error("source %0d frees virtual chunk %0d, which no piece holds", source, vchunk);
              errors++;
            end
            vchunk_owner[vchunk] = 0;
          end
        end
      end
      if (u_dut.grant_valid) begin
        int tag;
        int tenant;
        int need;
        tag = int'(u_dut.u_grant.granted.tag);
        if (!model.exists(tag)) begin
          $error("grant of unknown tag %0d", tag);
          errors++;
        end else begin
          tenant = model[tag].fmt % 4;
          need   = model[tag].need;
          if (int'(u_dut.u_grant.granted.chunks) != need) begin
            $error("tag %0d op %s format %0d blocks %0d: %0d chunks granted, expected %0d", tag,
                   model[tag].op.name(), model[tag].fmt, model[tag].nblk, u_dut.u_grant.granted.chunks, need);
            errors++;
          end
          if (int'(u_dut.u_grant.granted.vbase) != next_vbase) begin
            $error("tag %0d: virtual base %0d, expected %0d", tag, u_dut.u_grant.granted.vbase, next_vbase);
            errors++;
          end
          if (held_total + need > NUM_CHUNK) begin
            $error("tag %0d: %0d chunks granted with %0d of %0d held", tag, need, held_total, NUM_CHUNK);
            errors++;
          end
          if (held_tenant[tenant] != 0 && held_tenant[tenant] + need > int'(tenant_cfg[tenant].credit_cap)) begin
            $error("tag %0d: tenant %0d granted %0d chunks over its cap of %0d with %0d held", tag, tenant,
                   need, tenant_cfg[tenant].credit_cap, held_tenant[tenant]);
            errors++;
          end
          for (int index = 0; index < need; index++) begin
            int vchunk;
            vchunk = (int'(u_dut.u_grant.granted.vbase) + index) % NUM_VCHUNK;
            if (vchunk_owner[vchunk] != 0) begin
              $error("tag %0d: virtual chunk %0d granted while tag %0d holds it", tag, vchunk,
                     vchunk_owner[vchunk] - 1);
              errors++;
            end
            vchunk_owner[vchunk] = tag + 1;
          end
          held_total += need;
          held_tenant[tenant] += need;
          if (held_tenant[tenant] > held_peak[tenant]) held_peak[tenant] = held_tenant[tenant];
          next_vbase = (next_vbase + need) % NUM_VCHUNK;
          model[tag].vbase = int'(u_dut.u_grant.granted.vbase);
          model[tag].granted = 1;
          grants_seen++;
        end
      end
      if (u_dut.grant_valid) begin
        grant_cycles.push_back(clock_count);
        grant_cycle_of[int'(u_dut.u_grant.granted.tag)] = clock_count;
      end
    end
  end

  // Compare records, landing strobes and outcomes of the Compare engine
  int compare_records = 0;
  int compares_done = 0;
  int compares_missed = 0;

  task automatic check_compare_record(int tag, fxn_dmov_pkg::dmov_cmp_landed_t record);
    int fmt;
    int data_offset;
    int meta_offset;
    fmt = model[tag].fmt;
    data_offset = int'(data_addr(tag, model[tag].blk_offset * unit_bytes(fmt)) % 64);
    meta_offset = int'(meta_addr(tag, model[tag].blk_offset * fmt_meta[fmt]) % 64);
    if (!(model[tag].op inside {POP_COMPARE, POP_CAW}) || !model[tag].granted) begin
      $error("tag %0d: compare record for a %s piece", tag, model[tag].op.name());
      errors++;
    end else if (int'(record.compare.vbase) != model[tag].vbase ||
                 int'(record.compare.chunks) != model[tag].host_chunks ||
                 int'(record.media_vbase) != (model[tag].vbase + model[tag].host_chunks) % NUM_VCHUNK ||
                 int'(record.media_chunks) != model[tag].media_chunks ||
                 record.caw != (model[tag].op == POP_CAW) ||
                 int'(record.compare.tenant) != fmt % 4) begin
      $error("tag %0d: compare record base %0d chunks %0d media %0d+%0d caw %0d, expected %0d %0d %0d+%0d",
             tag, record.compare.vbase, record.compare.chunks, record.media_vbase,
             record.media_chunks, record.caw, model[tag].vbase, model[tag].host_chunks,
             (model[tag].vbase + model[tag].host_chunks) % NUM_VCHUNK, model[tag].media_chunks);
      errors++;
    end else if (model[tag].seg_err_data != 0 && int'(record.compare.data_offset) != data_offset) begin
      $error("tag %0d: compare data offset %0d, expected %0d", tag, record.compare.data_offset,
             data_offset);
      errors++;
    end else if (!fmt_ext[fmt] && fmt_meta[fmt] != 0 && model[tag].seg_err_meta != 0 &&
                 int'(record.compare.meta_offset) != meta_offset) begin
      $error("tag %0d: compare metadata offset %0d, expected %0d", tag,
             record.compare.meta_offset, meta_offset);
      errors++;
    end
    compare_records++;
  endtask

  // End a Compare or CAW piece once its landing event, its compare outcome and any write stream
  // are in
  task automatic try_finish_compare(int tag);
    if (model[tag].event_seen && model[tag].compare_seen &&
        (model[tag].op == POP_COMPARE || !model[tag].compare_passed || model[tag].stream_done)) begin
      if (model[tag].op == POP_CAW && model[tag].stream_done) begin
        finish_streamed(tag);
      end else begin
        finish_piece(tag);
      end
    end
  endtask

  // Check the engine's event: the landing error, then the first differing block, else success
  task automatic check_compare_done(int tag);
    status_t want_status;
    int want_blk;
    want_blk = 0;
    if (model[tag].expect_status != STATUS_SUCCESS) begin
      want_status = model[tag].expect_status;
    end else if (model[tag].diff_block >= 0) begin
      want_status = make_status(SCT_MEDIA, SC_COMPARE_FAILURE, 1'b0);
      want_blk = model[tag].diff_block;
      compares_missed++;
    end else begin
      want_status = STATUS_SUCCESS;
    end
    if (!(model[tag].op inside {POP_COMPARE, POP_CAW}) || model[tag].compare_seen) begin
      $error("tag %0d: compare event for a %s piece", tag, model[tag].op.name());
      errors++;
    end else if (evt.status !== want_status || int'(evt.blk) != want_blk) begin
      $error("tag %0d: compare event status %h block %0d, expected %h block %0d", tag, evt.status,
             evt.blk, want_status, want_blk);
      errors++;
    end
    compares_done++;
    model[tag].compare_seen = 1;
    model[tag].compare_passed = (want_status == STATUS_SUCCESS);
    if (model[tag].op == POP_CAW && model[tag].compare_passed) go_queue.push_back(tag);
    try_finish_compare(tag);
  endtask

  always @(posedge clk) begin
    if (u_dut.cmp_write_en) begin
      check_compare_record(int'(u_dut.cmp_write_tag), u_dut.cmp_write_data);
    end
    if (u_dut.cmp_landed_en) begin
      int tag;
      tag = int'(u_dut.cmp_landed_tag);
      if (!model.exists(tag) || u_dut.cmp_landed_status !== model[tag].expect_status) begin
        $error("tag %0d: host regions landed with status %h", tag, u_dut.cmp_landed_status);
        errors++;
      end else begin
        // The tracker sends a compare piece's media read only once its host data has landed
        model[tag].host_landed = 1;
        if (u_dut.cmp_landed_status == STATUS_SUCCESS) start_media_read(tag);
      end
    end
  end

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while (model.size() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (model.size() != 0) begin
      $error("%0d pieces still in flight after %0d cycles", model.size(), limit);
      errors++;
      $display("  gate %0d piece %0d summary %0d block %0d landed %0d tokens %0d steps %0d",
               u_dut.u_drain.u_hout.gate_state, u_dut.read_piece_valid, u_dut.summary_valid,
               u_dut.u_drain.u_hout.gate_block, u_dut.u_drain.u_hout.gate_landed, u_dut.u_drain.u_hout.token_count,
               u_dut.u_drain.u_hout.step_count);
      $display("  route %0d packets %0d", u_dut.u_land.route_valid, packets.size());
      $display(
          "  step kind %0d rd %0d data_ready %0d meta_ready %0d seg_loaded %0d seg_valid %0d discard %0d rdv %0d",
          u_dut.u_drain.u_hout.step.kind, u_dut.u_drain.u_hout.rd_data_valid, u_dut.u_drain.u_hout.data_ready,
          u_dut.u_drain.u_hout.meta_ready, u_dut.u_drain.u_data_builder.seg_loaded, u_dut.u_drain.u_data_builder.seg_valid,
          u_dut.u_drain.u_data_builder.discard, u_dut.u_drain.u_hout.rd_valid);
      foreach (model[tag]) begin
        $display("  tag %0d write %0d format %0d blocks %0d", tag, model[tag].is_write,
                 model[tag].fmt, model[tag].nblk);
      end
    end
    repeat (200) @(posedge clk);
    for (int tenant = 0; tenant < CFG.num_tenant; tenant++) begin
      if (u_dut.u_grant.u_alloc.u_credit.land_count[tenant] != '0) begin
        $error("tenant %0d keeps %0d landing slots charged with no piece in flight", tenant,
               u_dut.u_grant.u_alloc.u_credit.land_count[tenant]);
        errors++;
      end
    end
    if (u_dut.u_grant.u_alloc.free_total != 10'd512 || held_total != 0) begin
      $error("%0d buffer chunks not returned, %0d by the model", 512 - int'(u_dut.u_grant.u_alloc.free_total),
             held_total);
      errors++;
    end
  endtask

  task automatic random_piece(bit allow_big);
    int fmt;
    int nblk;
    int limit;
    fmt   = $urandom_range(NUM_FORMAT - 1);
    limit = (fmt_block[fmt] == 512) ? (allow_big ? 128 : 16) : (allow_big ? 16 : 3);
    nblk  = 1 + $urandom_range(limit - 1);
    send_piece(rnd(50), fmt, nblk, $urandom_range(9));
  endtask

  int start_cycle;
  int cycles;

  // Lay out a fresh host buffer shared by the pieces of one command
  task automatic new_shared_buffer();
    shared_data_pages.delete();
    shared_meta_pages.delete();
    for (int page = 0; page < 8; page++) begin
      shared_data_pages.push_back(next_page);
      next_page += 1 + page % 2;
    end
    shared_meta_pages.push_back(next_page);
    next_page += 2;
    shared_meta_in_page = 8 * $urandom_range(200);
    shared_pi = new_pi_fields();
  endtask

  // Grant to landing event of write pieces, worst by tenant
  int granted_at[int];
  int granted_tenant[int];
  int land_worst[4];
  int land_count[4];
  int land_last[4];

  always @(posedge clk) begin
    if (evt_valid && evt_ready && evt.kind == PEV_WR_LANDED && granted_at.exists(int'(evt.tag))) begin
      int tag;
      int tenant;
      tag = int'(evt.tag);
      tenant = granted_tenant[tag];
      if (cycle_count - granted_at[tag] > land_worst[tenant]) begin
        land_worst[tenant] = cycle_count - granted_at[tag];
      end
      land_count[tenant]++;
      land_last[tenant] = cycle_count;
      granted_at.delete(tag);
    end
  end

  // Busy landing slots that host-in steps over
  int slot_steps = 0;
  int slot_takes = 0;

  always @(posedge clk) begin
    if (u_dut.u_land.u_hin.ring_full) slot_steps++;
    if (u_dut.u_land.u_hin.take_seg) slot_takes++;
  end

  // Landing slots each tenant holds in host-in, against its landing count at the credit stage
  int slots_held[4] = '{0, 0, 0, 0};
  int slots_held_peak[4] = '{0, 0, 0, 0};
  int land_charged_peak[4] = '{0, 0, 0, 0};

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_land.u_hin.take_seg) slots_held[int'(u_dut.u_land.u_hin.take_tenant)]++;
      if (u_dut.u_land.u_hin.u_retire.retire) slots_held[int'(u_dut.u_land.u_hin.u_retire.retire_tenant)]--;
      for (int tenant = 0; tenant < 4; tenant++) begin
        int charged;
        charged = int'(u_dut.u_grant.u_alloc.u_credit.land_held[tenant]);
        if (slots_held[tenant] > slots_held_peak[tenant]) slots_held_peak[tenant] = slots_held[tenant];
        if (charged > land_charged_peak[tenant]) land_charged_peak[tenant] = charged;
        if (slots_held[tenant] > charged) begin
          $error("tenant %0d holds %0d landing slots with %0d charged", tenant, slots_held[tenant],
                 charged);
          errors++;
        end
        if (charged > LANDING_CAP) begin
          $error("tenant %0d charged %0d landing slots, over its cap of %0d", tenant, charged,
                 LANDING_CAP);
          errors++;
        end
      end
    end
  end

  // Pieces that host-out took before the walker had answered them in full, and turns of them that
  // ended before a block whose segments were not in
  int early_entries = 0;
  int starved_pauses = 0;
  int failed_resumes = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_drain.u_hout.piece_ready && u_dut.u_drain.u_hout.piece_start_block != '0 &&
        (u_dut.u_drain.u_hout.summary_err || u_dut.u_drain.u_hout.piece_stopped)) begin
      failed_resumes++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_drain.u_hout.gate_state == 3'd2 && u_dut.u_drain.u_hout.token_valid &&
        u_dut.u_drain.u_hout.token_ready && !u_dut.u_drain.u_hout.gate_last &&
        u_dut.u_drain.u_hout.starve_pause) begin
      starved_pauses++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_drain.u_hsched.piece_ready && !u_dut.u_drain.u_hsched.summary_valid) begin
      early_entries++;
      $display("  [%0d] tag %0d of format %0d, %0d blocks, taken before its answer ended", cycle_count,
               u_dut.u_drain.u_hsched.piece.tag, model[int'(u_dut.u_drain.u_hsched.piece.tag)].fmt,
               u_dut.u_drain.u_hsched.piece.blocks);
    end
  end

  // Port rates: beats between the first and last beat of a phase
  localparam int NUM_PORT = 4;
  string port_name[NUM_PORT] = '{"host-in", "host-out", "media-in", "media-out"};
  int port_beats[NUM_PORT];
  int port_first[NUM_PORT];
  int port_last[NUM_PORT];
  int cycle_count = 0;
  logic [NUM_PORT-1:0] port_fire;

  assign port_fire = {
    med_wr_tvalid && med_wr_tready,
    mbeat_valid && mbeat_ready,
    hwr_beat_valid && hwr_beat_ready,
    hrd_beat_valid && hrd_beat_ready
  };

  always @(posedge clk) begin
    cycle_count++;
    for (int port = 0; port < NUM_PORT; port++) begin
      if (port_fire[port]) begin
        if (port_beats[port] == 0) port_first[port] = cycle_count;
        port_last[port] = cycle_count;
        port_beats[port]++;
      end
    end
  end

  task automatic clear_rates();
    for (int port = 0; port < NUM_PORT; port++) begin
      port_beats[port] = 0;
    end
  endtask

  task automatic report_rates();
    for (int port = 0; port < NUM_PORT; port++) begin
      if (port_beats[port] > 0) begin
        $display("  %s: %0d beats in %0d cycles, %0d%% of one line a cycle", port_name[port],
                 port_beats[port], port_last[port] - port_first[port] + 1,
                 100 * port_beats[port] / (port_last[port] - port_first[port] + 1));
      end
    end
  endtask

  task automatic stream_phase(string title, int fmt, int nblk, int count, int mode);
    $display("%s", title);
    clear_rates();
    for (int index = 0; index < count; index++) begin
      send_piece(mode == 2 ? (index % 2 == 0) : (mode == 1), fmt, nblk, 0);
    end
    wait_idle(400000);
    report_rates();
  endtask

  initial begin
    for (int tag = 0; tag < 64; tag++) tag_pool.push_back(tag);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    $display("phase 1: every format, one block, random offsets, writes then reads");
    for (int round = 0; round < 4; round++) begin
      for (int fmt = 0; fmt < NUM_FORMAT; fmt++) begin
        send_piece(1'b1, fmt, 1, $urandom_range(20));
        send_piece(1'b0, fmt, 1, $urandom_range(20));
      end
    end
    wait_idle(200000);
    $display("  %0d pieces done, %0d errors", pieces_done, errors);
    if ($test$plusargs("short")) $finish;

    $display("phase 2: random pieces up to 64 KiB with backpressure on every port");
    for (int count = 0; count < 120; count++) begin
      random_piece(1'b1);
    end
    wait_idle(400000);
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    busy_mode = 1;
    ready_percent = 100;
    stream_phase("phase 3: all four ports busy, 4 KiB blocks", 5, 16, 40, 2);
    stream_phase("phase 3a: 4 KiB writes alone", 5, 16, 20, 1);
    stream_phase("phase 3b: 4 KiB reads alone", 5, 16, 20, 0);
    stream_phase("phase 3c: 512 + 8 extended, both directions", 1, 64, 40, 2);
    stream_phase("phase 3d: 512 + 8 separate, both directions", 2, 64, 40, 2);
    $display("  %0d errors", errors);
    busy_mode = 0;
    ready_percent = 70;

    $display("phase 3e: one-block writes of one command, 512 + 8 separate");
    for (int command = 0; command < 4; command++) begin
      new_shared_buffer();
      shared_buffer = 1;
      clear_rates();
      for (int block = 0; block < 48; block++) begin
        send_piece(1'b1, 2, 1, block);
      end
      shared_buffer = 0;
      wait_idle(200000);
      report_rates();
    end
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    $display("phase 3f: error responses on merged data and metadata reads of one command");
    for (int command = 0; command < 6; command++) begin
      int data_block;
      int meta_block;
      longint addr;
      new_shared_buffer();
      bad_line.delete();

      // Spoil one data line of a block and the metadata line of another
      data_block = $urandom_range(47);
      meta_block = $urandom_range(47);
      addr = longint'(shared_data_pages[data_block/8]) * PAGE + (data_block % 8) * 512 +
          64 * $urandom_range(7);
      bad_line[addr>>6] = 1'b1;
      addr = longint'(shared_meta_pages[0]) * PAGE + shared_meta_in_page + meta_block * 8;
      bad_line[addr>>6] = 1'b1;
      $display("  command %0d: bad data line in block %0d, bad metadata line at block %0d",
               command, data_block, meta_block);

      shared_buffer = 1;
      for (int block = 0; block < 48; block++) begin
        send_piece(1'b1, 2, 1, block);
      end
      shared_buffer = 0;
      wait_idle(200000);
    end
    bad_line.delete();
    $display("  %0d data and %0d metadata reads failed, %0d and %0d of them merged",
             bad_data_reads, bad_meta_reads, merged_data_fails, merged_meta_fails);
    if (merged_data_fails == 0 || merged_meta_fails == 0) begin
      $error("no error response reached a merged data read and a merged metadata read");
      errors++;
    end
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    $display("phase 3g: protection settings of every PI type, checks off");
    pi_zero_prinfo = 1;
    for (int pi_type = 1; pi_type <= 3; pi_type++) begin
      for (int fmt = 0; fmt < NUM_FORMAT; fmt++) begin
        ns_cfg[fmt].pi_type = 2'(pi_type);
        ns_cfg[fmt].guard32 = (pi_type == 2) && (fmt_meta[fmt] >= 16);
      end
      for (int count = 0; count < 10; count++) begin
        random_piece(1'b0);
      end
      wait_idle(200000);
    end
    for (int fmt = 0; fmt < NUM_FORMAT; fmt++) begin
      ns_cfg[fmt].pi_type = '0;
      ns_cfg[fmt].guard32 = 1'b0;
    end
    pi_zero_prinfo = 0;
    $display("  %0d protection settings and %0d sent events checked, %0d errors", pi_sets_checked,
             wr_sent_checked, errors);

    $display("phase 4: walker, host and media errors");
    inject_errors = 1;
    for (int count = 0; count < 80; count++) begin
      random_piece(1'b0);
    end
    wait_idle(400000);
    inject_errors = 0;
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    $display("phase 5: back-to-back one-block pieces, one grant a cycle, one every three per tenant");
    begin
      int tags[$];
      int tag;
      int per_tenant[4];
      int most;
      int bound;
      for (int round = 0; round < 2; round++) begin
        tags.delete();
        if (round == 0) begin
          new_shared_buffer();
          shared_buffer = 1;
          for (int block = 0; block < 32; block++) begin
            prepare_piece(POP_WRITE, 2, 1, block, tag);
            tags.push_back(tag);
          end
          shared_buffer = 0;
        end else begin
          for (int index = 0; index < 32; index++) begin
            prepare_piece(POP_READ, (index % 3 == 0) ? 5 : index % 5, 1, $urandom_range(20), tag);
            tags.push_back(tag);
          end
        end
        grant_cycles.delete();
        grant_cycle_of.delete();
        per_tenant = '{0, 0, 0, 0};
        foreach (tags[index]) begin
          per_tenant[model[tags[index]].fmt%4]++;
        end
        most = 0;
        foreach (per_tenant[tenant]) begin
          if (per_tenant[tenant] > most) most = per_tenant[tenant];
        end
        bound = (3 * most > tags.size()) ? 3 * most : tags.size();
        foreach (tags[index]) begin
          offer_piece(tags[index], index != tags.size() - 1);
        end
        repeat (bound + 12) @(posedge clk);
        // Time the grants of this phase's tags alone, from the first to the last
        begin
          int first;
          int last;
          int seen;
          first = -1;
          last = -1;
          seen = 0;
          foreach (tags[index]) begin
            if (grant_cycle_of.exists(tags[index])) begin
              int at;
              at = grant_cycle_of[tags[index]];
              grant_cycle_of.delete(tags[index]);
              seen++;
              if (first < 0 || at < first) first = at;
              if (at > last) last = at;
            end
          end
          if (seen != tags.size() || last - first + 1 > bound + 2) begin
            $error("%0d of %0d one-block %s granted in %0d cycles, expected all in at most %0d", seen,
                   tags.size(), round ? "reads" : "writes", last - first + 1, bound + 2);
            errors++;
          end
          $display("  %0d one-block %s granted in %0d cycles", seen, round ? "reads" : "writes",
                   last - first + 1);
        end
        wait_idle(200000);
      end
    end
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    $display("phase 6: full buffer, credit returned while pieces wait");
    begin
      int granted_before;
      bit sent_all;
      go_hold = 1;
      granted_before = grants_seen;
      sent_all = 0;
      fork
        begin
          for (int index = 0; index < 5; index++) begin
            send_piece(1'b1, 5, 16, 0);
          end
          sent_all = 1;
        end
      join_none
      while (grants_seen - granted_before < 3) @(posedge clk);
      repeat (3000) @(posedge clk);
      $display("  %0d of 5 pieces of 129 chunks granted with writes held, %0d chunks held",
               grants_seen - granted_before, held_total);
      if (grants_seen - granted_before != 3 || u_dut.u_grant.u_alloc.u_credit.list_count[1] != 2) begin
        $error("a full buffer granted %0d of 5 pieces of 129 chunks, expected 3",
               grants_seen - granted_before);
        errors++;
      end
      go_hold = 0;
      while (!sent_all) @(posedge clk);
      for (int count = 0; count < 60; count++) begin
        random_piece(1'b1);
      end
      wait_idle(400000);
    end
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    $display("phase 7: tenant credit caps");
    tenant_cfg[1].credit_cap = 10'd4;
    tenant_cfg[2].credit_cap = 10'd40;
    held_peak = '{0, 0, 0, 0};
    for (int count = 0; count < 60; count++) begin
      int fmt;
      fmt = $urandom_range(NUM_FORMAT - 1);
      send_piece(rnd(60), fmt, (fmt_block[fmt] == 512) ? 1 + $urandom_range(7) : 1 + $urandom_range(1),
                 $urandom_range(9));
    end
    wait_idle(400000);
    $display("  tenant chunk peaks %0d %0d %0d %0d, caps 512 4 40 512", held_peak[0], held_peak[1],
             held_peak[2], held_peak[3]);
    if (held_peak[1] > 65 || held_peak[2] > 105) begin
      $error("a capped tenant held more than its cap beside one piece");
      errors++;
    end
    tenant_cfg[1].credit_cap = 10'd512;
    tenant_cfg[2].credit_cap = 10'd512;
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    $display("phase 7a: host read caps by tenant, tenant 1 at one read in flight");
    tenant_cfg[1].read_cap = 20'd64;
    tenant_cfg[1].credit_cap = 10'd300;
    land_worst = '{0, 0, 0, 0};
    land_count = '{0, 0, 0, 0};
    for (int round = 0; round < 3; round++) begin
      send_piece(1'b1, 5, 16, $urandom_range(3));
      send_piece(1'b1, 5, 16, $urandom_range(3));
      for (int count = 0; count < 6; count++) begin
        int tag;
        int waited;
        prepare_piece(POP_WRITE, 0, 8, $urandom_range(7), tag);
        offer_piece(tag, 1'b0);
        waited = 0;
        while (granted_at.exists(tag) && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
      end
      wait_idle(400000);
    end
    $display("  grant to landing, worst of %0d tenant 0 pieces %0d cycles, of %0d tenant 1 pieces %0d",
             land_count[0], land_worst[0], land_count[1], land_worst[1]);
    $display("  %0d host reads checked against the caps", read_cap_checks);
    if (land_worst[0] > LAND_LIMIT) begin
      $error("a 4 KiB write of tenant 0 landed %0d cycles after its grant, over %0d", land_worst[0],
             LAND_LIMIT);
      errors++;
    end
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    // Tenant 0 takes more slots than the ring holds while tenant 1's slots wait for its cap. Each
    // of its blocks starts 256 bytes before a page boundary, so it takes two slots.
    $display("phase 7b: landing slots of a capped tenant stepped over");
    land_worst = '{0, 0, 0, 0};
    land_count = '{0, 0, 0, 0};
    land_last = '{0, 0, 0, 0};
    slot_steps = 0;
    slot_takes = 0;
    tenant_cfg[1].credit_cap = 10'd400;
    send_piece(1'b1, 5, 16, 0);
    send_piece(1'b1, 5, 16, 0);
    send_piece(1'b1, 5, 16, 0);
    fixed_in_page = PAGE - 256;
    for (int count = 0; count < STEP_PIECES; count++) begin
      send_piece(1'b1, 0, 1, 0);
    end
    fixed_in_page = -1;
    wait_idle(400000);
    $display("  %0d slots taken, %0d busy slots stepped over", slot_takes, slot_steps);
    $display("  last landing of %0d tenant 0 pieces at %0d, of %0d tenant 1 pieces at %0d",
             land_count[0], land_last[0], land_count[1], land_last[1]);
    if (slot_steps == 0) begin
      $error("the take position never met a busy slot");
      errors++;
    end
    if (land_last[0] > land_last[1]) begin
      $error("tenant 0's one-block writes waited for the slots of tenant 1");
      errors++;
    end
    tenant_cfg[1].read_cap = 20'd40960;
    tenant_cfg[1].credit_cap = 10'd512;
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    $display("phase 8: Compare and CAW pieces landing from two slots");
    for (int round = 0; round < 2; round++) begin
      inject_errors = (round == 1);
      for (int count = 0; count < 50; count++) begin
        int fmt;
        int nblk;
        fmt  = $urandom_range(NUM_FORMAT - 1);
        nblk = (fmt_block[fmt] == 512) ? 1 + $urandom_range(15) : 1 + $urandom_range(2);
        case ($urandom_range(3))
          0: send_op(POP_COMPARE, fmt, nblk, $urandom_range(9));
          1: send_op(POP_CAW, fmt, nblk, $urandom_range(9));
          default: random_piece(1'b0);
        endcase
      end
      wait_idle(400000);
    end
    inject_errors = 0;
    $display("  %0d compare records checked, %0d compare events, %0d of them miscompares",
             compare_records, compares_done, compares_missed);
    if (compare_records == 0 || compares_done == 0 || compares_missed == 0) begin
      $error("no Compare or CAW piece reached the Compare engine, or none missed");
      errors++;
    end
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    $display("phase 9: zero pieces with generated PI, and CAW pairs whose Write strips the PI");
    write_pract = 1;
    for (int round = 0; round < 2; round++) begin
      inject_errors = (round == 1);
      for (int count = 0; count < 60; count++) begin
        int fmt;
        int nblk;
        int pick;
        fmt  = $urandom_range(NUM_FORMAT - 1);
        nblk = (fmt_block[fmt] == 512) ? 1 + $urandom_range(15) : 1 + $urandom_range(1);
        pick = $urandom_range(3);
        // A stripped pair needs metadata of exactly the PI
        if (pick == 2 && fmt_meta[fmt] != 8) pick = 0;
        use_pi_ns = (pick != 3) && (fmt_meta[fmt] != 0);
        if (!use_pi_ns) begin
          random_piece(1'b0);
        end else if (pick == 2) begin
          send_op(POP_CAW, fmt, nblk, 0);
        end else begin
          send_op(POP_ZEROES_PI, fmt, nblk, $urandom_range(9));
        end
        use_pi_ns = 0;
      end
      wait_idle(400000);
    end
    inject_errors = 0;
    write_pract = 0;
    $display("  %0d zero piece beats and %0d stripped write beats checked", zero_beats_checked,
             strip_beats_checked);
    if (zero_beats_checked == 0 || strip_beats_checked == 0) begin
      $error("no zero piece or stripped CAW write reached the media write stream");
      errors++;
    end
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    // Tenant 0 floods one-block writes at one 64-byte host read in flight, each read answered no
    // sooner than SLOW_READ cycles after its request, while tenant 1 sends 4 KiB writes one at a
    // time. Each flood block starts 256 bytes before a page boundary, so it takes two slots and
    // one chunk.
    $display("phase 10: landing slots of one tenant's one-block writes at a small read cap");
    for (int tag = 64; tag < SECOND_SLOT; tag++) tag_pool.push_back(tag);
    tenant_cfg[0].read_cap = 20'd64;
    slow_tenant = 0;
    slow_cycles = SLOW_READ;
    fixed_in_page = PAGE - 256;
    land_worst = '{0, 0, 0, 0};
    land_count = '{0, 0, 0, 0};
    slots_held_peak = '{0, 0, 0, 0};
    land_charged_peak = '{0, 0, 0, 0};
    for (int count = 0; count < FLOOD_PIECES; count++) begin
      send_piece(1'b1, 0, 1, 0);
    end
    fixed_in_page = -1;
    for (int count = 0; count < 4; count++) begin
      int tag;
      int waited;
      prepare_piece(POP_WRITE, 5, 1, $urandom_range(3), tag);
      offer_piece(tag, 1'b0);
      waited = 0;
      while (granted_at.exists(tag) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
    end
    $display("  tenant 0 peaks: %0d landing slots held, %0d charged, cap %0d",
             slots_held_peak[0], land_charged_peak[0], LANDING_CAP);
    $display("  grant to landing, worst of %0d tenant 1 pieces %0d cycles, limit %0d", land_count[1],
             land_worst[1], CAPPED_LAND_LIMIT);
    wait_idle(400000);
    if (land_charged_peak[0] < LANDING_CAP - 1) begin
      $error("tenant 0 never reached its landing cap");
      errors++;
    end
    if (slots_held_peak[0] > LANDING_CAP) begin
      $error("tenant 0 held %0d landing slots, over its cap of %0d", slots_held_peak[0], LANDING_CAP);
      errors++;
    end
    if (land_count[1] != 4 || land_worst[1] > CAPPED_LAND_LIMIT) begin
      $error("%0d tenant 1 writes landed, the slowest %0d cycles after its grant, limit %0d",
             land_count[1], land_worst[1], CAPPED_LAND_LIMIT);
      errors++;
    end
    tenant_cfg[0].read_cap = 20'd40960;
    slow_tenant = -1;
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    $display("phase 11: read answers longer than the segment rings, and reads of other tenants behind them");
    begin
      int tag;
      int early_before;
      early_before = early_entries;

      // 512 B blocks in 1,024 data segments, and one-block 4 KiB reads of tenant 1 behind it
      send_long(0, 16, 0, 8, 0, -1, -1);
      for (int count = 0; count < 4; count++) begin
        prepare_piece(POP_READ, 5, 1, count, tag);
        offer_piece(tag, 1'b0);
      end
      // 512 + 8 separate, 8,192 data segments and two metadata parts of 512
      send_long(2, 128, 0, 8, 1, -1, -1);
      // 512 + 64 separate, two metadata parts of 512 segments and 1,024 data segments
      send_long(4, 16, 0, 8, 1, -1, -1);
      // 512 + 8 extended, 1,040 segments of data and metadata together
      send_long(1, 16, 0, 8, 0, -1, -1);
      for (int count = 0; count < 4; count++) begin
        prepare_piece(POP_READ, 7, 1, count, tag);
        offer_piece(tag, 1'b0);
      end
      wait_idle(400000);

      // 4 KiB blocks in 1,024 segments each, two long pieces of one tenant, then a short one
      send_long(7, 4, 0, 4, 1, -1, -1);
      send_long(7, 2, 4, 4, 1, -1, -1);
      send_long(2, 8, 0, 4, 1, -1, -1);
      wait_idle(400000);

      // Failed segments that the walker reaches after the piece has started
      send_long(0, 16, 0, 8, 0, 700, -1);
      send_long(2, 64, 0, 8, 1, -1, 300);
      send_long(2, 64, 0, 8, 1, 900, 10);
      prepare_piece(POP_READ, 5, 1, 0, tag);
      offer_piece(tag, 1'b0);
      wait_idle(400000);

      // Uncorrectable blocks early in pieces whose answers are still being written, so their
      // drained blocks must take their segments for the walker to end the answers
      send_long(0, 16, 0, 8, 0, -1, -1, 1);
      send_long(2, 64, 0, 8, 1, -1, -1, 0);
      send_long(7, 4, 0, 4, 1, -1, -1, 1);
      prepare_piece(POP_READ, 5, 1, 0, tag);
      offer_piece(tag, 1'b0);
      wait_idle(400000);

      // The same with a walker slower than host-out, so that the pieces are paused before and
      // after they fail, and resumed with the failure known
      send_long(0, 16, 0, 8, 0, -1, -1, 3, 6);
      send_long(0, 16, 0, 8, 0, 800, -1, -1, 6);
      send_long(2, 64, 0, 8, 1, -1, 400, -1, 3);
      prepare_piece(POP_READ, 5, 1, 0, tag);
      offer_piece(tag, 1'b0);
      wait_idle(400000);

      $display("  %0d pieces taken before their answers ended, %0d of their turns ended before a block whose segments were not in",
               early_entries - early_before, starved_pauses);
      $display("  %0d turns resumed a piece that had failed", failed_resumes);
      if (failed_resumes == 0) begin
        $error("no turn resumed a piece that had failed after it was paused");
        errors++;
      end
      if (starved_pauses == 0) begin
        $error("no turn of a streaming piece ended before a block whose segments were not in");
        errors++;
      end
      if (early_entries - early_before != 16) begin
        $error("%0d pieces were taken before their answers ended, expected the 16 long ones",
               early_entries - early_before);
        errors++;
      end
    end
    $display("  %0d pieces done, %0d errors", pieces_done, errors);

    $display("%0d credit reports, %0d grants passed an older piece of another tenant", credits_seen,
             grants_passed);
    if (grants_passed == 0) begin
      $error("no grant passed an older piece of another tenant");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #20000000;
    $error("watchdog: test did not finish");
    $display("TEST FAILED (watchdog)");
    $finish;
  end

  // Drive the stub ports from one process
  // A stub can lower a valid line and raise it for the next item in one time step, and Verilator
  // commits the nonblocking writes of a task or loop in source order, not run order. The stubs
  // therefore set these variables with blocking writes, and only this block drives the ports. The
  // block is placed last so that the processes above keep their random seeds.
  always @(ctx_send_valid, ctx_send, piece_send_valid, piece_send, seg_send_valid, seg_send,
           mbeat_send_valid, mbeat_send) begin
    ctx_valid <= ctx_send_valid;
    ctx <= ctx_send;
    piece_valid <= piece_send_valid;
    piece <= piece_send;
    seg_valid <= seg_send_valid;
    seg <= seg_send;
    mbeat_valid <= mbeat_send_valid;
    mbeat <= mbeat_send;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
