// Tracker unit testbench

module tb_track;
  import fxn_pkg::*;

`ifdef TB_REDUCED
  localparam fxn_cfg_t CFG = FXN_CFG_REDUCED;
`else
  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
`endif
  localparam int NUM_NS = CFG.num_ns;
  localparam int NUM_SLOT = CFG.num_slot;
  localparam int NUM_TAG = CFG.num_tag;

  // SQs under deletion, raised only by the deletion phase
  logic [CFG.num_qp-1:0] sq_deleting = '0;
  localparam int DeleteSqs = 8;
  localparam int CANCEL_SLACK = 8;
  localparam bit WR_SENT = 1'b1;
  localparam status_t FAILED_FUSED = '{
      dnr: 1'b0,
      more: 1'b0,
      crd: 2'b00,
      sct: SCT_GENERIC,
      sc: SC_ABORT_FAILED_FUSED
  };

  // Expected piece of a command
  typedef struct {
    longint unsigned slba;
    int nblk;
    int offset;
    int ns;
  } exp_piece_t;

  typedef enum int {
    CMD_READ,
    CMD_WRITE,
    CMD_FLUSH,
    CMD_FLUSH_ALL,
    CMD_ABORT,
    CMD_COMPARE,
    CMD_CAW,
    CMD_ZEROES,
    CMD_UNCORR,
    CMD_DSM
  } cmd_kind_t;

  // Failing status of a piece and the block it names
  typedef struct {
    bit fail;
    status_t status;
    int blk;
    bit media;
    bit sent;
  } verdict_t;

  typedef struct {
    bit busy;
    cmd_kind_t kind;
    int ns;
    int tenant;
    longint unsigned slba;
    int blocks;
    bit fua;
    bit lr;
    int unsigned bytes;
    int issued;
    int finished;
    bit failed;
    int fail_offset;
    status_t fail_status;
    int after_fail;
    bit [NUM_NS-1:0] flush_left;
    int second_slot;
    status_t second_status;
    bit is_second;
    bit atomic;
    bit multi;
    int sqid;
    bit may_delete;
    bit deallocate;
    int list_bytes;
    bit list_ended;
    bit list_failed;
    bit checked;
    bit check_ok;
    int load_seq;
  } cmd_model_t;

  typedef struct {
    bit busy;
    int slot;
    piece_op_e op;
    int ns;
    longint unsigned slba;
    int nblk;
    int offset;
    bit fua;
    bit lr;
    bit accepted;
    bit host_done;
    bit media_done;
    bit landed;
    bit media_sent;
    status_t host_status;
    status_t media_status;
    int host_blk;
    bit lock_active;
    bit write_phase;
    int events_left;
    verdict_t verdict;
  } tag_model_t;

  typedef struct {
    longint due;
    piece_evt_t evt;
  } timed_evt_t;

  logic clk;
  logic rst_n;
  ns_cfg_t ns_cfg[NUM_NS];
  logic ctx_valid;
  cmd_ctx_t ctx;
  bit ctx_send_valid;
  cmd_ctx_t ctx_send;
  logic adm_cmd_valid;
  logic adm_cmd_ready;
  adm_cmd_t adm_cmd;
  logic win_release_valid;
  bytes_t win_release_bytes;
  logic piece_req_valid;
  piece_req_t piece_req;
  logic piece_gnt_valid;
  logic piece_gnt_ready;
  ns_t piece_gnt_ns;
  logic piece_gnt_free;
  logic [CFG.num_ns-1:0] free_ns;
  logic piece_valid;
  logic piece_ready;
  logic credit_valid;
  piece_credit_t credit;
  logic credit_room;
  piece_t piece;
  logic dmov_evt_valid;
  logic dmov_evt_ready;
  piece_evt_t dmov_evt;
  logic med_cmd_valid;
  logic med_cmd_ready;
  med_cmd_t med_cmd;
  logic media_evt_valid;
  logic media_evt_ready;
  piece_evt_t media_evt;
  logic cpl_valid;
  logic cpl_ready;
  cpl_req_t cpl;
  logic clear_valid;
  ns_t clear_ns;
  logic lower_valid;
  ns_t lower_ns;
  logic release_valid;
  ns_t release_ns;
  logic go_valid;
  ns_t go_ns;
  slot_t go_slot;
  logic go_ok;

  // Barrier pieces go to the bench's space engine, which sends no Verify and no media request
  logic space_valid;
  piece_t space_piece;
  lock_acq_t space_acq;
  logic verify_acq_ready;
  logic space_cmd_ready;
  // The Copy engine's ports stay idle here
  logic copy_step_ready;
  logic copy_note_valid;
  copy_note_t copy_note;
  logic copy_acq_ready;
  logic copy_rel_ready;
  logic copy_cmd_ready;

  fxn_track #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .sq_deleting(sq_deleting),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .adm_cmd_valid(adm_cmd_valid),
      .adm_cmd_ready(adm_cmd_ready),
      .adm_cmd(adm_cmd),
      .piece_req_valid(piece_req_valid),
      .piece_req(piece_req),
      .piece_gnt_valid(piece_gnt_valid),
      .piece_gnt_ready(piece_gnt_ready),
      .piece_gnt_ns(piece_gnt_ns),
      .piece_gnt_free(piece_gnt_free),
      .free_ns(free_ns),
      .win_release_valid(win_release_valid),
      .win_release_bytes(win_release_bytes),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .credit_valid(credit_valid),
      .credit(credit),
      .credit_room(credit_room),
      .dmov_evt_valid(dmov_evt_valid),
      .dmov_evt_ready(dmov_evt_ready),
      .dmov_evt(dmov_evt),
      .space_valid(space_valid),
      .space_ready(1'b1),
      .space_piece(space_piece),
      .space_acq(space_acq),
      .verify_acq_valid(1'b0),
      .verify_acq_ready(verify_acq_ready),
      .verify_acq('0),
      .space_cmd_valid(1'b0),
      .space_cmd_ready(space_cmd_ready),
      .space_cmd('0),
      .space_release_valid(release_valid),
      .space_release_ns(release_ns),
      .space_go_valid(go_valid),
      .space_go_ns(go_ns),
      .space_go_slot(go_slot),
      .space_go_ok(go_ok),
      .spare_want(1'b0),
      .spare_valid(),
      .spare_tag(),
      .spare_return_valid(1'b0),
      .spare_return_ready(),
      .spare_return_tag('0),
      .med_cmd_valid(med_cmd_valid),
      .med_cmd_ready(med_cmd_ready),
      .med_cmd(med_cmd),
      .media_evt_valid(media_evt_valid),
      .media_evt_ready(media_evt_ready),
      .media_evt(media_evt),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl(cpl),
      .barrier_clear_valid(clear_valid),
      .barrier_clear_ns(clear_ns),
      .barrier_lower_valid(lower_valid),
      .barrier_lower_ns(lower_ns),
      .copy_go_valid(1'b0),
      .copy_go('0),
      .copy_step_valid(1'b0),
      .copy_step_ready(copy_step_ready),
      .copy_step('0),
      .copy_note_valid(copy_note_valid),
      .copy_note_ready(1'b1),
      .copy_note(copy_note),
      .copy_acq_valid(1'b0),
      .copy_acq_ready(copy_acq_ready),
      .copy_acq('0),
      .copy_rel_valid(1'b0),
      .copy_rel_ready(copy_rel_ready),
      .copy_rel('0),
      .copy_cmd_valid(1'b0),
      .copy_cmd_ready(copy_cmd_ready),
      .copy_cmd('0)
  );

  cmd_model_t cmds[NUM_SLOT];
  exp_piece_t expected[NUM_SLOT][$];
  tag_model_t tags[NUM_TAG];
  timed_evt_t dmov_plan[$];
  timed_evt_t media_plan[$];
  adm_cmd_t adm_queue[$];
  int free_slots[$];
  longint cycle;
  int errors;
  int err_pct;
  int busy_pct;
  int completed;
  int commands_sent;
  int pieces_seen;
  int failed_commands;
  int cancelled_pieces;
  int flush_pieces;
  int aborts;
  int deletions;
  int dropped_grants;
  int free_grants;
  int scrubbed;
  int cut_commands;
  bit deleted_first;
  int one_piece_splits;
  int flush_open;
  int edge_splits;
  // Grant piece requests in arrival order, as a rate limiter without limits would
  piece_req_t granted_queue[$];
  longint window_bytes;
  int ahead_count[NUM_NS];
  int expect_second;
  int lock_waits;
  int lock_checks;
  int compares;
  int caws;
  int miscompares;
  int barriers;
  int hot_pct;
  int barrier_pct;
  int barrier_state[NUM_NS];
  int atomic_live[NUM_NS];
  int multi_live[NUM_NS];
  int atomic_writes;
  int rate_ns;
  int rate_choice;
  longint first_piece;
  longint last_piece;
  int rate_pieces;
  longint barrier_since[NUM_NS];
  // Barrier commands: the order of loads per namespace, and the command whose piece was admitted
  int load_count[NUM_NS];
  int barrier_slot[NUM_NS];
  int barrier_seq[NUM_NS];
  int req_slots[$];
  int space_pieces;
  int list_pieces;
  int failed_lists;
  int failed_checks;
  int held_later;
  // Range checks of landed lists, reported to the splitter when due
  typedef struct {
    longint due;
    int slot;
    bit ok;
  } check_plan_t;
  check_plan_t check_plan[$];

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Report each list check when it is due
  // The simulator seeds processes in the order of declaration, and the rate figures depend on the
  // seeds of the bench models below. Keep this block third, and add new processes after the test
  // sequence.
  always @(posedge clk) begin
    if (!rst_n) begin
      go_valid <= 1'b0;
      go_ns <= '0;
      go_slot <= '0;
      go_ok <= 1'b0;
    end else begin
      go_valid <= 1'b0;
      for (int i = 0; i < check_plan.size(); i++) begin
        if (check_plan[i].due <= cycle) begin
          int slot;
          slot = check_plan[i].slot;
          go_valid <= 1'b1;
          go_ns <= ns_t'(cmds[slot].ns);
          go_slot <= slot_t'(slot);
          go_ok <= check_plan[i].ok;
          cmds[slot].checked = 1'b1;
          cmds[slot].check_ok = check_plan[i].ok;
          if (!check_plan[i].ok) failed_checks++;
          check_plan.delete(i);
          break;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      piece_gnt_valid <= 1'b0;
      piece_gnt_ns <= '0;
      piece_gnt_free <= 1'b0;
    end else begin
      if (piece_req_valid) begin
        if (piece_req.bytes > 65536) fail($sformatf("piece request of %0d bytes", piece_req.bytes));
        ahead_count[int'(piece_req.ns)]++;
        if (ahead_count[int'(piece_req.ns)] > 2) begin
          fail($sformatf("namespace %0d has more than two pieces requested", piece_req.ns));
        end
        granted_queue.push_back(piece_req);
        req_slots.push_back(int'(dut.u_split.u_step.state_slot[int'(piece_req.ns)]));
      end
      if (piece_gnt_valid && piece_gnt_ready) begin
        piece_gnt_valid <= 1'b0;
      end
      if ((!piece_gnt_valid || piece_gnt_ready) && granted_queue.size() > 0 &&
          $urandom_range(0, 99) >= busy_pct) begin
        piece_req_t head;
        bit free;
        int slot;
        head = granted_queue.pop_front();
        slot = req_slots.pop_front();
        // From the admission of a barrier command, no later command of its namespace may lock
        if (cmds[slot].busy && raises_barrier(slot)) begin
          barrier_slot[int'(head.ns)] = slot;
          barrier_seq[int'(head.ns)] = cmds[slot].load_seq;
        end
        ahead_count[int'(head.ns)]--;
        // A piece of a stopped command is granted without charge and holds no window bytes
        free = free_ns[int'(head.ns)];
        if (!free) window_bytes += longint'(head.bytes);
        else free_grants++;
        piece_gnt_valid <= 1'b1;
        piece_gnt_ns <= head.ns;
        piece_gnt_free <= free;
      end
      if (win_release_valid) begin
        window_bytes -= longint'(win_release_bytes);
        if (window_bytes < 0) fail("window released more bytes than were granted");
      end
    end
  end

  function automatic void fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endfunction

  function automatic bit raises_barrier(input int slot);
    return (cmds[slot].kind == CMD_ZEROES) || (cmds[slot].kind == CMD_UNCORR)
        || ((cmds[slot].kind == CMD_DSM) && cmds[slot].deallocate && cmds[slot].check_ok);
  endfunction

  function automatic status_t pick_error();
    case ($urandom_range(
        0, 3
    ))
      0: return make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
      1: return make_status(SCT_MEDIA, SC_UNRECOVERED_READ, 1'b0);
      2: return make_status(SCT_MEDIA, SC_WRITE_FAULT, 1'b0);
      default: return make_status(SCT_MEDIA, SC_DEALLOCATED, 1'b0);
    endcase
  endfunction

  function automatic status_t maybe_error();
    if ($urandom_range(0, 99) < err_pct) return pick_error();
    return STATUS_SUCCESS;
  endfunction

  function automatic bit is_error(input status_t status);
    return status != STATUS_SUCCESS;
  endfunction

  // Split a command the way the specification describes
  function automatic void plan_pieces(input int slot);
    ns_cfg_t cfg;
    longint unsigned granule;
    longint unsigned position;
    int offset;
    int cap;
    int count;
    exp_piece_t item;
    cfg = ns_cfg[cmds[slot].ns];
    cap = cfg.lba_4k ? 16 : 128;
    expected[slot].delete();
    if (!cfg.boundary_en && (cmds[slot].blocks <= int'(cfg.awun) + 1)
        && (cmds[slot].blocks <= cap)
        && (cfg.granule_shift >= 5'd16 || cmds[slot].blocks <= (1 << cfg.granule_shift))) begin
      item.slba = cmds[slot].slba;
      item.nblk = cmds[slot].blocks;
      item.offset = 0;
      item.ns = cmds[slot].ns;
      expected[slot].push_back(item);
      one_piece_splits++;
      return;
    end
    granule  = 64'd1 << cfg.granule_shift;
    position = cmds[slot].slba;
    offset   = 0;
    while (offset < cmds[slot].blocks) begin
      longint unsigned to_edge;
      to_edge = granule - ((position - longint'(cfg.nabo)) & (granule - 1));
      count   = cmds[slot].blocks - offset;
      if (to_edge < longint'(count)) begin
        count = int'(to_edge);
        edge_splits++;
      end
      if (cap < count) count = cap;
      item.slba = position;
      item.nblk = count;
      item.offset = offset;
      item.ns = cmds[slot].ns;
      expected[slot].push_back(item);
      position += longint'(count);
      offset += count;
    end
  endfunction

  // Whether a command's blocks reach into a second granule
  function automatic bit spans_two(input int slot);
    ns_cfg_t cfg;
    longint unsigned granule;
    longint unsigned to_edge;
    cfg = ns_cfg[cmds[slot].ns];
    granule = 64'd1 << cfg.granule_shift;
    to_edge = granule - ((cmds[slot].slba - longint'(cfg.nabo)) & (granule - 1));
    return longint'(cmds[slot].blocks) > to_edge;
  endfunction

  // Pick namespace settings that exercise granules and the one-piece rule
  task automatic configure_namespaces();
    for (int n = 0; n < NUM_NS; n++) begin
      ns_cfg[n] = '0;
      ns_cfg[n].valid = ($urandom_range(0, 9) != 0);
      ns_cfg[n].tenant = tenant_t'($urandom_range(0, 3));
      ns_cfg[n].lba_4k = $urandom_range(0, 1);
      ns_cfg[n].boundary_en = $urandom_range(0, 1);
      case ($urandom_range(
          0, 3
      ))
        0: ns_cfg[n].granule_shift = 5'($urandom_range(0, 2));
        1: ns_cfg[n].granule_shift = 5'($urandom_range(3, 7));
        2: ns_cfg[n].granule_shift = 5'($urandom_range(8, 12));
        default: ns_cfg[n].granule_shift = 5'($urandom_range(16, 31));
      endcase
      ns_cfg[n].nabo = 16'($urandom_range(0, 40));
      ns_cfg[n].awun = 16'($urandom_range(0, 1) ? $urandom_range(0, 7) : $urandom_range(8, 200));
      ns_cfg[n].nsze = 48'h1_0000_0000;
      ns_cfg[n].acwu = 16'hFFFF;
      // Give each namespace its own bucket range, sometimes a single bucket
      ns_cfg[n].bucket_base = bucket_t'(n * (CFG.num_bucket / NUM_NS));
      ns_cfg[n].bucket_shift = 4'($urandom_range(0, $clog2(CFG.num_bucket / NUM_NS)));
    end
    ns_cfg[0].valid = 1'b1;
  endtask

  // Create one command and broadcast its context
  task automatic issue_command();
    int slot;
    int ns;
    int choice;
    int cap;
    cmd_ctx_t next;
    adm_cmd_t entry;
    slot = free_slots.pop_front();
    cmds[slot] = '{default: '0};
    cmds[slot].busy = 1'b1;
    choice = (rate_choice >= 0) ? rate_choice : $urandom_range(0, 99);
    // Keep one flush open at a time, because media commands carry no slot
    if (flush_open != 0 && choice >= 4 && choice < 12) choice = 20;
    do ns = $urandom_range(0, NUM_NS - 1); while (!ns_cfg[ns].valid);
    if (rate_ns >= 0) ns = rate_ns;
    cmds[slot].ns = ns;
    cmds[slot].tenant = ns_cfg[ns].tenant;
    cmds[slot].sqid = 1 + slot % DeleteSqs;
    cmds[slot].may_delete = sq_deleting[cmds[slot].sqid];
    if (choice < 4) begin
      cmds[slot].kind = CMD_ABORT;
    end else if (choice < 8) begin
      cmds[slot].kind = CMD_FLUSH;
    end else if (choice < 12) begin
      cmds[slot].kind = CMD_FLUSH_ALL;
      cmds[slot].ns = 0;
      cmds[slot].tenant = $urandom_range(0, 4);
    end else if (choice < 18 && free_slots.size() != 0) begin
      cmds[slot].kind = CMD_CAW;
    end else if (choice < 24) begin
      cmds[slot].kind = CMD_COMPARE;
    end else if (choice < 60) begin
      cmds[slot].kind = CMD_READ;
    end else begin
      cmds[slot].kind = CMD_WRITE;
    end
    if (barrier_pct != 0 && $urandom_range(0, 99) < barrier_pct) begin
      case ($urandom_range(0, 3))
        0: cmds[slot].kind = CMD_ZEROES;
        1: cmds[slot].kind = CMD_UNCORR;
        default: cmds[slot].kind = CMD_DSM;
      endcase
      cmds[slot].deallocate = ($urandom_range(0, 7) != 0);
      cmds[slot].list_bytes = 16 * $urandom_range(1, 256);
    end
    cap = ns_cfg[ns].lba_4k ? 16 : 128;
    case ($urandom_range(
        0, 5
    ))
      0: cmds[slot].blocks = 1;
      1: cmds[slot].blocks = $urandom_range(1, 8);
      2: cmds[slot].blocks = $urandom_range(1, int'(ns_cfg[ns].awun) + 1);
      3: cmds[slot].blocks = $urandom_range(cap - 2, cap + 2);
      4: cmds[slot].blocks = $urandom_range(1, 64);
      default: cmds[slot].blocks = $urandom_range(100, 400);
    endcase
    if (rate_choice >= 0) cmds[slot].blocks = 1;
    // A barrier command is one piece of at most 65,536 blocks
    if (cmds[slot].kind == CMD_ZEROES || cmds[slot].kind == CMD_UNCORR) begin
      cmds[slot].blocks = $urandom_range(1, 600);
    end
    // Keep a fused pair within two granules and one piece
    if (cmds[slot].kind == CMD_CAW) begin
      int limit;
      limit = (ns_cfg[ns].granule_shift > 5'd7) ? cap : (1 << ns_cfg[ns].granule_shift);
      if (limit > cap) limit = cap;
      cmds[slot].blocks = $urandom_range(1, limit);
    end
    if ($urandom_range(0, 99) < hot_pct) begin
      cmds[slot].slba = longint'($urandom_range(0, 48));
    end else begin
      cmds[slot].slba = ($urandom_range(0, 3) == 0) ? {$urandom(), $urandom()} :
          longint'($urandom_range(0, 4000));
    end
    cmds[slot].fua = $urandom_range(0, 1);
    cmds[slot].lr = $urandom_range(0, 1);
    cmds[slot].bytes = (cmds[slot].kind == CMD_READ || cmds[slot].kind == CMD_WRITE
        || cmds[slot].kind == CMD_COMPARE || cmds[slot].kind == CMD_CAW)
        ? cmds[slot].blocks * (ns_cfg[ns].lba_4k ? 4096 : 512) : 0;
    cmds[slot].fail_offset = -1;
    if (cmds[slot].kind == CMD_FLUSH || cmds[slot].kind == CMD_FLUSH_ALL) flush_open++;
    expected[slot].delete();
    if (cmds[slot].kind == CMD_CAW) begin
      exp_piece_t item;
      item.slba = cmds[slot].slba;
      item.nblk = cmds[slot].blocks;
      item.offset = 0;
      item.ns = cmds[slot].ns;
      expected[slot].push_back(item);
      cmds[slot].atomic = !ns_cfg[ns].boundary_en && spans_two(slot);
      cmds[slot].second_slot = free_slots.pop_front();
      cmds[cmds[slot].second_slot] = '{default: '0};
      cmds[cmds[slot].second_slot].busy = 1'b1;
      cmds[cmds[slot].second_slot].is_second = 1'b1;
      caws++;
    end else if (cmds[slot].kind == CMD_READ || cmds[slot].kind == CMD_WRITE
        || cmds[slot].kind == CMD_COMPARE) begin
      if (cmds[slot].kind == CMD_COMPARE) compares++;
      plan_pieces(slot);
      cmds[slot].multi = (expected[slot].size() > 1);
      cmds[slot].atomic = (cmds[slot].kind == CMD_WRITE) && (expected[slot].size() == 1)
          && !ns_cfg[ns].boundary_en && spans_two(slot);
      if (cmds[slot].atomic) atomic_writes++;
    end else if (cmds[slot].kind == CMD_FLUSH) begin
      cmds[slot].flush_left = '0;
      cmds[slot].flush_left[ns] = 1'b1;
    end else if (cmds[slot].kind == CMD_FLUSH_ALL) begin
      for (int n = 0; n < NUM_NS; n++) begin
        cmds[slot].flush_left[n] = ns_cfg[n].valid && (ns_cfg[n].tenant == cmds[slot].tenant);
      end
    end

    next = '0;
    next.slot = slot_t'(slot);
    next.tenant = tenant_t'(cmds[slot].tenant);
    next.ns = ns_t'(cmds[slot].ns);
    next.nsid = 32'(cmds[slot].ns + 1);
    next.slba = cmds[slot].slba;
    next.nlb = NLB_W'(cmds[slot].blocks - 1);
    next.fua = cmds[slot].fua;
    next.lr = cmds[slot].lr;
    next.sqid = qid_t'(cmds[slot].sqid);
    case (cmds[slot].kind)
      CMD_WRITE: next.opcode = OPC_WRITE;
      CMD_COMPARE: next.opcode = OPC_COMPARE;
      CMD_CAW: begin
        next.opcode = OPC_COMPARE;
        next.fuse   = FUSE_FIRST;
      end
      CMD_FLUSH: next.opcode = OPC_FLUSH;
      CMD_FLUSH_ALL: begin
        next.opcode = OPC_FLUSH;
        next.nsid   = 32'hFFFF_FFFF;
      end
      CMD_ZEROES: next.opcode = OPC_WRITE_ZEROES;
      CMD_UNCORR: next.opcode = OPC_WRITE_UNCORR;
      CMD_DSM: begin
        next.opcode = OPC_DSM;
        next.slba = '0;
        next.nlb = '0;
        next.cdw10[7:0] = 8'(cmds[slot].list_bytes / 16 - 1);
        next.cdw11[2] = cmds[slot].deallocate;
      end
      default: next.opcode = OPC_READ;
    endcase
    ctx_send_valid = 1'b1;
    ctx_send = next;
    @(posedge clk);
    if (cmds[slot].kind == CMD_CAW) begin
      next.slot = slot_t'(cmds[slot].second_slot);
      next.opcode = OPC_WRITE;
      next.fuse = FUSE_SECOND;
      ctx_send = next;
      @(posedge clk);
    end
    ctx_send_valid = 1'b0;

    entry = '0;
    entry.slot = slot_t'(slot);
    entry.abort = (cmds[slot].kind == CMD_ABORT);
    entry.sqid = qid_t'(cmds[slot].sqid);
    entry.ns = ns_t'(cmds[slot].ns);
    entry.tenant = tenant_t'(cmds[slot].tenant);
    entry.bytes = cmds[slot].bytes;
    if (cmds[slot].kind == CMD_CAW) begin
      entry.fused = 1'b1;
      entry.second_slot = slot_t'(cmds[slot].second_slot);
    end
    adm_queue.push_back(entry);
    commands_sent++;
  endtask

  // Drive admitted commands with random gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      adm_cmd_valid <= 1'b0;
    end else begin
      if (adm_cmd_valid && adm_cmd_ready) begin
        adm_cmd_valid <= 1'b0;
      end
      if ((!adm_cmd_valid || adm_cmd_ready) && (adm_queue.size() != 0) && ($urandom_range(
              0, 99
          ) >= busy_pct / 2)) begin
        adm_cmd_valid <= 1'b1;
        adm_cmd <= adm_queue.pop_front();
      end
    end
  end

  // Pieces taken and waiting for their credit report
  piece_credit_t credit_wait[$];
  int credits_reported = 0;
  int credits_passed = 0;

  // Data mover model: credit stalls, then landed events
  always @(posedge clk) begin
    piece_ready <= ($urandom_range(0, 99) >= busy_pct);
    if (rst_n && piece_valid && piece_ready) begin
      int slot;
      int tag;
      exp_piece_t item;
      timed_evt_t plan;
      piece_op_e want_op;
      slot = int'(piece.slot);
      tag  = int'(piece.tag);
      pieces_seen++;
      if (rate_pieces == 0) first_piece = cycle;
      last_piece = cycle;
      rate_pieces++;
      case (cmds[slot].kind)
        CMD_WRITE: want_op = POP_WRITE;
        CMD_COMPARE: want_op = POP_COMPARE;
        CMD_CAW: want_op = POP_CAW;
        default: want_op = POP_READ;
      endcase
      if (!cmds[slot].busy) begin
        fail($sformatf("piece for idle slot %0d", slot));
      end else if (cmds[slot].kind == CMD_DSM) begin
        // A deallocate's list is its first piece
        list_pieces++;
        if (piece.op != POP_LIST || !cmds[slot].deallocate || cmds[slot].issued != 0
            || int'(piece.nblk) != cmds[slot].list_bytes) begin
          fail($sformatf("slot %0d: list piece op %0d of %0d bytes, expected %0d bytes", slot,
                         piece.op, piece.nblk, cmds[slot].list_bytes));
        end
      end else if (expected[slot].size() == 0) begin
        fail($sformatf("slot %0d: piece beyond the planned split", slot));
      end else begin
        item = expected[slot].pop_front();
        if (piece.slba != item.slba || int'(piece.nblk) != item.nblk
            || int'(piece.blk_offset) != item.offset || int'(piece.ns) != item.ns) begin
          fail($sformatf(
               "slot %0d: piece slba %0h nblk %0d offset %0d, expected %0h %0d %0d",
               slot,
               piece.slba,
               piece.nblk,
               piece.blk_offset,
               item.slba,
               item.nblk,
               item.offset
               ));
        end
        if (piece.last != (expected[slot].size() == 0)) begin
          fail($sformatf("slot %0d: last flag %0b wrong", slot, piece.last));
        end
        if (int'(piece.tenant) != cmds[slot].tenant) fail("piece tenant wrong");
        if (piece.op != want_op) fail($sformatf("slot %0d: piece op %0d wrong", slot, piece.op));
        if (int'(piece.second_slot) != ((cmds[slot].kind == CMD_CAW) ? cmds[slot].second_slot : slot))
        begin
          fail($sformatf("slot %0d: piece names second slot %0d", slot, piece.second_slot));
        end
      end
      cmds[slot].issued++;
      if (cmds[slot].failed) cmds[slot].after_fail++;
      if (tags[tag].busy) fail($sformatf("tag %0d reused while busy", tag));
      // An atomic granule-spanning write never runs beside a multi-piece command
      if (cmds[slot].atomic && multi_live[cmds[slot].ns] != 0) begin
        fail($sformatf("slot %0d: atomic write takes credit beside a multi-piece command", slot));
      end
      if (cmds[slot].multi && atomic_live[cmds[slot].ns] != 0) begin
        fail($sformatf("slot %0d: multi-piece command takes credit beside an atomic write", slot));
      end
      if (cmds[slot].atomic) atomic_live[cmds[slot].ns]++;
      if (cmds[slot].multi) multi_live[cmds[slot].ns]++;
      tags[tag] = '{default: '0};
      tags[tag].busy = 1'b1;
      tags[tag].slot = slot;
      tags[tag].op = piece.op;
      tags[tag].ns = int'(piece.ns);
      tags[tag].slba = piece.slba;
      tags[tag].nblk = int'(piece.nblk);
      tags[tag].offset = int'(piece.blk_offset);
      tags[tag].fua = cmds[slot].fua;
      tags[tag].lr = cmds[slot].lr;
      tags[tag].accepted = 1'b1;
      if (piece.op == POP_LIST) tags[tag].nblk = 1;
      credit_wait.push_back('{tag: tag_t'(tag), tenant: piece.tenant, op: piece.op});
    end
  end

  // Grant credit out of order between tenants and in order within one, then land write data
  always @(posedge clk) begin
    credit_valid <= 1'b0;
    if (rst_n && credit_room && (credit_wait.size() != 0) && ($urandom_range(0, 99) >= busy_pct)) begin
      int pick;
      int tag;
      timed_evt_t plan;
      pick = $urandom_range(0, credit_wait.size() - 1);
      for (int index = 0; index < pick; index++) begin
        if (credit_wait[index].tenant == credit_wait[pick].tenant) begin
          pick = index;
          break;
        end
      end
      if (pick != 0) credits_passed++;
      credits_reported++;
      credit_valid <= 1'b1;
      credit <= credit_wait[pick];
      tag = int'(credit_wait[pick].tag);
      if (credit_wait[pick].op != POP_READ) begin
        plan.due = cycle + $urandom_range(2, 120);
        plan.evt.tag = tag_t'(tag);
        plan.evt.kind = PEV_WR_LANDED;
        plan.evt.status = maybe_error();
        plan.evt.blk = is_error(plan.evt.status) ? NLB_W'($urandom_range(0, tags[tag].nblk - 1)) :
            '0;
        tags[tag].host_status = plan.evt.status;
        tags[tag].host_blk = int'(plan.evt.blk);
        dmov_plan.push_back(plan);
      end
      credit_wait.delete(pick);
    end
  end

  // Send data mover events that are due
  always @(posedge clk) begin
    if (!rst_n) begin
      dmov_evt_valid <= 1'b0;
    end else begin
      if (dmov_evt_valid && dmov_evt_ready) begin
        dmov_evt_valid <= 1'b0;
        note_event(dmov_evt);
      end
      if (!dmov_evt_valid || dmov_evt_ready) begin
        for (int i = 0; i < dmov_plan.size(); i++) begin
          if (dmov_plan[i].due <= cycle) begin
            dmov_evt_valid <= 1'b1;
            dmov_evt <= dmov_plan[i].evt;
            dmov_plan.delete(i);
            break;
          end
        end
      end
    end
  end

  function automatic bit writes_media(input piece_op_e op);
    return (op == POP_WRITE) || (op == POP_CAW);
  endfunction

  // Check that no two pieces in conflicting modes touch the same blocks at once
  function automatic void check_lock(input int tag);
    for (int t = 0; t < NUM_TAG; t++) begin
      if (t != tag && tags[t].busy && tags[t].lock_active && tags[t].ns == tags[tag].ns
          && (writes_media(
              tags[t].op
          ) || writes_media(
              tags[tag].op
          )) && tags[t].slba < tags[tag].slba + longint'(tags[tag].nblk) &&
              tags[tag].slba < tags[t].slba + longint'(tags[t].nblk)) begin
        fail($sformatf(
             "tag %0d (op %0d, LBA %0d+%0d) reaches the media while tag %0d (op %0d, LBA %0d+%0d) holds namespace %0d",
             tag,
             tags[tag].op,
             tags[tag].slba,
             tags[tag].nblk,
             t,
             tags[t].op,
             tags[t].slba,
             tags[t].nblk,
             tags[t].ns
             ));
      end
    end
    lock_checks++;
  endfunction

  function automatic void plan_media(input int tag, input piece_event_e kind, input status_t status,
                                     input int blk);
    timed_evt_t plan;
    plan.due = cycle + $urandom_range(2, 160);
    plan.evt.tag = tag_t'(tag);
    plan.evt.kind = kind;
    plan.evt.status = status;
    plan.evt.blk = NLB_W'(blk);
    if (kind == PEV_MEDIA_DONE) media_plan.push_back(plan);
    else dmov_plan.push_back(plan);
    tags[tag].events_left++;
  endfunction

  // Media model: check commands and plan their responses
  always @(posedge clk) begin
    med_cmd_ready <= ($urandom_range(0, 99) >= busy_pct);
    if (rst_n && med_cmd_valid && med_cmd_ready) begin
      int tag;
      int slot;
      status_t status;
      timed_evt_t plan;
      piece_op_e want_op;
      tag = int'(med_cmd.tag);
      if (med_cmd.op == POP_FLUSH) begin
        if (tags[tag].busy) fail($sformatf("flush tag %0d already busy", tag));
        tags[tag] = '{default: '0};
        tags[tag].busy = 1'b1;
        tags[tag].op = POP_FLUSH;
        tags[tag].ns = int'(med_cmd.ns);
        tags[tag].slot = -1;
        for (int s = 0; s < NUM_SLOT; s++) begin
          if (cmds[s].busy && (cmds[s].kind == CMD_FLUSH || cmds[s].kind == CMD_FLUSH_ALL)
              && cmds[s].flush_left[med_cmd.ns] && tags[tag].slot < 0) begin
            tags[tag].slot = s;
          end
        end
        if (tags[tag].slot < 0) begin
          fail($sformatf("flush of namespace %0d with no flush waiting", med_cmd.ns));
        end else begin
          slot = tags[tag].slot;
          cmds[slot].flush_left[med_cmd.ns] = 1'b0;
          cmds[slot].issued++;
          if (cmds[slot].failed) cmds[slot].after_fail++;
          flush_pieces++;
        end
        plan_media(tag, PEV_MEDIA_DONE, maybe_error(), 0);
      end else if (!tags[tag].busy) begin
        fail($sformatf("media command for idle tag %0d", tag));
      end else begin
        want_op = (tags[tag].op == POP_WRITE || (tags[tag].op == POP_CAW && tags[tag].write_phase))
            ? POP_WRITE : tags[tag].op;
        if (med_cmd.op != want_op) fail($sformatf("tag %0d media op wrong", tag));
        if (tags[tag].media_sent && !tags[tag].write_phase) begin
          fail($sformatf("tag %0d sent to the media twice", tag));
        end
        if (tags[tag].op != POP_READ && !(tags[tag].landed && !is_error(
                tags[tag].host_status
            ))) begin
          fail($sformatf("tag %0d sent to the media before its data landed", tag));
        end
        if (tags[tag].op == POP_CAW && tags[tag].write_phase && tags[tag].verdict.fail) begin
          fail($sformatf("tag %0d fused write sent after a failed compare", tag));
        end
        if (med_cmd.slba != tags[tag].slba || int'(med_cmd.nlb) != tags[tag].nblk - 1
            || int'(med_cmd.ns) != tags[tag].ns || med_cmd.fua != tags[tag].fua
            || med_cmd.lr != tags[tag].lr || med_cmd.deac) begin
          fail($sformatf("tag %0d media command fields wrong", tag));
        end
        if (barrier_state[tags[tag].ns] == 2) begin
          fail($sformatf("tag %0d reaches the media behind a cleared barrier", tag));
        end
        if (!tags[tag].lock_active) check_lock(tag);
        tags[tag].lock_active = 1'b1;
        tags[tag].media_sent  = 1'b1;
        tags[tag].events_left = 0;
        plan_media(tag, PEV_MEDIA_DONE, maybe_error(), 0);
        if (want_op != POP_WRITE) begin
          if (tags[tag].op == POP_READ) begin
            status = maybe_error();
            plan_media(tag, PEV_HOST_DONE, status, is_error(status) ? $urandom_range(
                       0, tags[tag].nblk - 1) : 0);
          end else begin
            if ($urandom_range(0, 99) < 15) begin
              status = make_status(SCT_MEDIA, SC_COMPARE_FAILURE, 1'b0);
              miscompares++;
            end else begin
              status = maybe_error();
            end
            plan_media(tag, PEV_CMP_DONE, status, is_error(status) ? $urandom_range(
                       0, tags[tag].nblk - 1) : 0);
          end
        end else if (WR_SENT) begin
          status = maybe_error();
          plan_media(tag, PEV_WR_SENT, status, is_error(status) ? $urandom_range(
                     0, tags[tag].nblk - 1) : 0);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      media_evt_valid <= 1'b0;
    end else begin
      if (media_evt_valid && media_evt_ready) begin
        media_evt_valid <= 1'b0;
        note_event(media_evt);
      end
      if (!media_evt_valid || media_evt_ready) begin
        for (int i = 0; i < media_plan.size(); i++) begin
          if (media_plan[i].due <= cycle) begin
            media_evt_valid <= 1'b1;
            media_evt <= media_plan[i].evt;
            media_plan.delete(i);
            break;
          end
        end
      end
    end
  end

  // Keep the failure of the lowest block, a sent-write error over the media status it caused
  function automatic verdict_t merge_verdict(input verdict_t old, input verdict_t incoming);
    if (!incoming.fail) return old;
    if (!old.fail) return incoming;
    if (old.sent) return old;
    if (incoming.sent) return incoming;
    if (incoming.blk < old.blk) return incoming;
    if (incoming.blk == old.blk && incoming.media) return incoming;
    return old;
  endfunction

  // Record a failure of a command at a block offset
  function automatic void note_failure(input int slot, input status_t status, input int position);
    if (is_error(status) && (!cmds[slot].failed || position < cmds[slot].fail_offset)) begin
      cmds[slot].failed = 1'b1;
      cmds[slot].fail_offset = position;
      cmds[slot].fail_status = status;
    end
  endfunction

  // Finish a piece in the model when its last event is taken
  task automatic note_event(input piece_evt_t event_in);
    int tag;
    int slot;
    bit finished;
    verdict_t arriving;
    tag = int'(event_in.tag);
    slot = tags[tag].slot;
    finished = 1'b0;
    if (tags[tag].op == POP_LIST) begin
      if (event_in.kind == PEV_WR_LANDED) begin
        // The space engine keeps a landed list, or frees a failed one, and so ends its piece. It
        // checks a kept list's ranges and reports the result, which one list in six fails.
        timed_evt_t plan;
        tags[tag].landed = 1'b1;
        plan.due = cycle + $urandom_range(2, 30);
        plan.evt = '0;
        plan.evt.tag = event_in.tag;
        plan.evt.kind = PEV_LIST_DONE;
        plan.evt.status = STATUS_SUCCESS;
        dmov_plan.push_back(plan);
        if (!is_error(event_in.status)) begin
          check_plan.push_back('{cycle + $urandom_range(4, 300), slot, $urandom_range(0, 5) != 0});
        end
      end else begin
        tags[tag].busy = 1'b0;
        cmds[slot].finished++;
        cmds[slot].list_ended = 1'b1;
        cmds[slot].list_failed = is_error(tags[tag].host_status);
        if (cmds[slot].list_failed) failed_lists++;
        note_failure(slot, tags[tag].host_status, 0);
      end
      return;
    end
    if (tags[tag].op inside {POP_WRITE_ZEROES, POP_WRITE_UNCORR, POP_DEALLOCATE}) begin
      tags[tag].busy = 1'b0;
      cmds[slot].finished++;
      note_failure(slot, event_in.status, 0);
      return;
    end
    if (tags[tag].op == POP_FLUSH) begin
      tags[tag].busy = 1'b0;
      cmds[slot].finished++;
      note_failure(slot, event_in.status, 0);
      return;
    end
    if (event_in.kind == PEV_WR_LANDED) begin
      tags[tag].landed = 1'b1;
      if (is_error(event_in.status) && tags[tag].op inside {POP_COMPARE, POP_CAW}) begin
        // The Compare engine frees a piece that failed to land and reports it without a media read
        tags[tag].verdict = '{1'b1, event_in.status, int'(event_in.blk), 1'b0, 1'b0};
        plan_media(tag, PEV_CMP_DONE, event_in.status, 0);
      end else if (is_error(event_in.status)) begin
        finished = 1'b1;
        tags[tag].verdict = '{1'b1, event_in.status, int'(event_in.blk), 1'b0, 1'b0};
        if (tags[tag].op == POP_CAW) cmds[cmds[slot].second_slot].second_status = FAILED_FUSED;
      end
    end else begin
      arriving.fail = is_error(event_in.status);
      arriving.status = event_in.status;
      arriving.blk = int'(event_in.blk);
      arriving.media = (event_in.kind == PEV_MEDIA_DONE);
      arriving.sent = (event_in.kind == PEV_WR_SENT);
      tags[tag].verdict = merge_verdict(tags[tag].verdict, arriving);
      tags[tag].events_left--;
      if (event_in.kind == PEV_MEDIA_DONE
          && !(tags[tag].op == POP_CAW && !tags[tag].write_phase)) begin
        tags[tag].lock_active = 1'b0;
      end
      if (tags[tag].events_left == 0) begin
        if (tags[tag].op == POP_CAW && !tags[tag].write_phase) begin
          if (tags[tag].verdict.fail) begin
            finished = 1'b1;
            tags[tag].lock_active = 1'b0;
            cmds[cmds[slot].second_slot].second_status = FAILED_FUSED;
          end else begin
            tags[tag].write_phase = 1'b1;
          end
        end else begin
          finished = 1'b1;
          if (tags[tag].op == POP_CAW) begin
            cmds[cmds[slot].second_slot].second_status = tags[tag].verdict.fail
                ? tags[tag].verdict.status : STATUS_SUCCESS;
            tags[tag].verdict.fail = 1'b0;
          end
        end
      end
    end
    if (finished) begin
      if (cmds[slot].atomic) atomic_live[cmds[slot].ns]--;
      if (cmds[slot].multi) multi_live[cmds[slot].ns]--;
      tags[tag].busy = 1'b0;
      tags[tag].lock_active = 1'b0;
      cmds[slot].finished++;
      if (tags[tag].verdict.fail) begin
        note_failure(slot, tags[tag].verdict.status, tags[tag].offset + tags[tag].verdict.blk);
      end
    end
  endtask

  // Check every completion against the model
  always @(posedge clk) begin
    cpl_ready <= ($urandom_range(0, 99) >= busy_pct);
    if (rst_n && cpl_valid && cpl_ready) begin
      int slot;
      status_t want;
      slot = int'(cpl.slot);
      if (expect_second >= 0) begin
        // The Write of a fused pair follows its Compare at once
        if (slot != expect_second) begin
          fail($sformatf("completion of slot %0d where Write slot %0d was due", slot, expect_second
               ));
        end else if (cpl.status != cmds[slot].second_status && !(deleted_first &&
                     cpl.status == make_status(SCT_GENERIC, SC_ABORT_SQ_DELETION, 1'b0))) begin
          fail($sformatf(
               "Write slot %0d status %h, expected %h", slot, cpl.status, cmds[slot].second_status
               ));
        end
        cmds[slot].busy = 1'b0;
        free_slots.push_back(slot);
        expect_second = -1;
        rate_ns = -1;
        rate_choice = -1;
      end else if (!cmds[slot].busy || cmds[slot].is_second) begin
        fail($sformatf("completion for idle or second slot %0d", slot));
      end else begin
        want = STATUS_SUCCESS;
        deleted_first = 1'b0;
        // A command of an SQ under deletion may end early, with or without pieces issued
        if (cmds[slot].kind != CMD_ABORT && cmds[slot].may_delete &&
            cpl.status == make_status(SCT_GENERIC, SC_ABORT_SQ_DELETION, 1'b0)) begin
          want = cpl.status;
          if (cmds[slot].issued != 0) cut_commands++;
          deleted_first = (cmds[slot].kind == CMD_CAW);
          deletions++;
          cancelled_pieces += expected[slot].size();
          expected[slot].delete();
          cmds[slot].flush_left = '0;
        end else if (cmds[slot].kind == CMD_ABORT) begin
          want = make_status(SCT_GENERIC, SC_ABORT_SQ_DELETION, 1'b0);
          aborts++;
        end else if (cmds[slot].failed) begin
          want = cmds[slot].fail_status;
          failed_commands++;
        end
        if (cmds[slot].finished != cmds[slot].issued) begin
          fail($sformatf(
               "slot %0d completed with %0d of %0d pieces done",
               slot,
               cmds[slot].finished,
               cmds[slot].issued
               ));
        end
        if (!cmds[slot].failed && (expected[slot].size() != 0 || cmds[slot].flush_left != '0)) begin
          fail($sformatf("slot %0d completed before every piece was issued", slot));
        end
        if (cmds[slot].failed) begin
          cancelled_pieces += expected[slot].size();
        end
        if (cmds[slot].after_fail > CANCEL_SLACK) begin
          fail($sformatf("slot %0d issued %0d pieces after its failure", slot, cmds[slot].after_fail
               ));
        end
        if (cpl.status != want || cpl.dw0 != '0) begin
          fail($sformatf("slot %0d status %h, expected %h", slot, cpl.status, want));
        end
        cmds[slot].busy = 1'b0;
        if (cmds[slot].kind == CMD_FLUSH || cmds[slot].kind == CMD_FLUSH_ALL) flush_open--;
        if (cmds[slot].kind == CMD_CAW) expect_second = cmds[slot].second_slot;
        free_slots.push_back(slot);
        completed++;
      end
    end
  end

  // Check that each namespace loads its commands in arrival order, less those the scrub took out
  int arrival[NUM_NS][$];
  int loads_checked;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_queue.enq_valid) arrival[int'(dut.u_queue.enq_ns)].push_back(int'(dut.u_queue.enq_slot));
      if (dut.u_queue.scrub_abort_valid && dut.u_queue.scrub_abort_ready) begin
        int ns;
        int found;
        ns = int'(dut.u_queue.scrub_ns);
        found = -1;
        foreach (arrival[ns][i]) if (found < 0 && arrival[ns][i] == int'(dut.u_queue.scrub_abort_slot)) found = i;
        if (found < 0) fail($sformatf("scrub took out slot %0d, which does not wait in namespace %0d",
                                      dut.u_queue.scrub_abort_slot, ns));
        else arrival[ns].delete(found);
      end
      if (dut.u_queue.load_valid) begin
        int ns;
        ns = int'(dut.u_queue.load_ns);
        load_count[ns]++;
        cmds[int'(dut.u_queue.load.slot)].load_seq = load_count[ns];
        if (arrival[ns].size() == 0) begin
          fail($sformatf("namespace %0d loaded slot %0d with none waiting", ns, dut.u_queue.load.slot));
        end else begin
          if (arrival[ns][0] != int'(dut.u_queue.load.slot))
            fail($sformatf("namespace %0d loaded slot %0d ahead of slot %0d", ns, dut.u_queue.load.slot,
                           arrival[ns][0]));
          void'(arrival[ns].pop_front());
          loads_checked++;
        end
      end
    end
  end

  // Note the commands of an SQ as it starts being deleted, and count the grants dropped for them
  always @(posedge clk) begin
    if (rst_n && dut.u_split.u_request.gnt_drop) dropped_grants++;
    if (rst_n && dut.u_queue.scrub_abort_valid && dut.u_queue.scrub_abort_ready) scrubbed++;
    for (int s = 0; s < NUM_SLOT; s++) begin
      if (cmds[s].busy && !cmds[s].is_second && sq_deleting[cmds[s].sqid]) cmds[s].may_delete = 1'b1;
    end
  end

  // Wait until every command has completed
  task automatic drain(input int limit);
    int waited;
    waited = 0;
    while ((completed != commands_sent || adm_queue.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (completed != commands_sent) begin
      fail($sformatf("%0d commands never completed", commands_sent - completed));
    end
    repeat (4) @(posedge clk);
    if (window_bytes != 0) begin
      fail($sformatf("%0d granted bytes never returned to the window", window_bytes));
    end
  endtask

  // Space engine model: hold a raised barrier a while after its clear, then lower it, free the
  // splitter and report the piece. It sends no media request of its own.
  int space_tag[NUM_NS];
  int space_state[NUM_NS];
  longint space_due[NUM_NS];
  localparam int SPACE_IDLE = 0;
  localparam int SPACE_WAIT_CLEAR = 1;
  localparam int SPACE_RUN = 2;

  always @(posedge clk) begin
    if (!rst_n) begin
      lower_valid <= 1'b0;
      lower_ns <= '0;
      release_valid <= 1'b0;
      release_ns <= '0;
      for (int n = 0; n < NUM_NS; n++) space_state[n] = SPACE_IDLE;
    end else begin
      lower_valid <= 1'b0;
      release_valid <= 1'b0;
      if (space_valid) begin
        int slot;
        int tag;
        int ns;
        piece_op_e want_op;
        slot = int'(space_piece.slot);
        tag = int'(space_piece.tag);
        ns = int'(space_piece.ns);
        space_pieces++;
        case (cmds[slot].kind)
          CMD_ZEROES: want_op = POP_WRITE_ZEROES;
          CMD_UNCORR: want_op = POP_WRITE_UNCORR;
          default: want_op = POP_DEALLOCATE;
        endcase
        if (!cmds[slot].busy || !(cmds[slot].kind inside {CMD_ZEROES, CMD_UNCORR, CMD_DSM})
            || space_piece.op != want_op || ns != cmds[slot].ns) begin
          fail($sformatf("space piece op %0d for slot %0d, which is no such barrier command",
                         space_piece.op, slot));
        end else begin
          if (cmds[slot].kind == CMD_DSM && cmds[slot].deallocate
              && (!cmds[slot].checked || cmds[slot].list_failed)) begin
            fail($sformatf("deallocate piece of slot %0d issued before its list was checked", slot));
          end
          if (int'(space_piece.nblk) != ((cmds[slot].kind != CMD_DSM) ? cmds[slot].blocks
              : (cmds[slot].deallocate && cmds[slot].check_ok) ? cmds[slot].list_bytes : 1)) begin
            fail($sformatf("space piece of slot %0d carries %0d blocks", slot, space_piece.nblk));
          end
          if (space_state[ns] != SPACE_IDLE) fail($sformatf("second barrier piece in namespace %0d", ns));
          if (raises_barrier(slot) != dut.u_lock.u_gate.barrier_up[ns]) begin
            fail($sformatf("barrier of namespace %0d is %0d as slot %0d reaches the space engine", ns,
                           dut.u_lock.u_gate.barrier_up[ns], slot));
          end
          if (tags[tag].busy) fail($sformatf("tag %0d reused while busy", tag));
          tags[tag] = '{default: '0};
          tags[tag].busy = 1'b1;
          tags[tag].slot = slot;
          tags[tag].op = space_piece.op;
          tags[tag].ns = ns;
          cmds[slot].issued++;
          space_tag[ns] = tag;
          if (raises_barrier(slot)) begin
            space_state[ns] = SPACE_WAIT_CLEAR;
            barrier_state[ns] = 1;
            barriers++;
          end else begin
            space_state[ns] = SPACE_RUN;
            space_due[ns] = cycle + $urandom_range(1, 10);
          end
        end
      end
      if (clear_valid) begin
        if (barrier_state[clear_ns] != 1 || space_state[clear_ns] != SPACE_WAIT_CLEAR)
          fail($sformatf("clear of namespace %0d not raised", clear_ns));
        for (int t = 0; t < NUM_TAG; t++) begin
          if (tags[t].busy && tags[t].lock_active && tags[t].ns == int'(clear_ns)) begin
            fail($sformatf("clear of namespace %0d while tag %0d is at the media", clear_ns, t));
          end
        end
        barrier_state[clear_ns] = 2;
        barrier_since[clear_ns] = cycle;
        space_state[clear_ns] = SPACE_RUN;
        space_due[clear_ns] = cycle + $urandom_range(1, 120);
      end
      for (int n = 0; n < NUM_NS; n++) begin
        if (space_state[n] == SPACE_RUN && cycle >= space_due[n]) begin
          timed_evt_t plan;
          int slot;
          slot = tags[space_tag[n]].slot;
          if (raises_barrier(slot)) begin
            lower_valid <= 1'b1;
            lower_ns <= ns_t'(n);
            barrier_state[n] = 0;
            barrier_slot[n] = -1;
          end
          release_valid <= 1'b1;
          release_ns <= ns_t'(n);
          plan.due = cycle + 1;
          plan.evt = '0;
          plan.evt.tag = tag_t'(space_tag[n]);
          plan.evt.kind = PEV_MEDIA_DONE;
          plan.evt.status = maybe_error();
          if (cmds[slot].kind == CMD_DSM && cmds[slot].deallocate && !cmds[slot].check_ok) begin
            plan.evt.status = make_status(SCT_GENERIC, SC_LBA_RANGE, 1'b1);
          end
          media_plan.push_back(plan);
          space_state[n] = SPACE_IDLE;
          break;
        end
      end
    end
  end

  task automatic run_phase(input string name, input int count, input int errors_pct,
                           input int stall_pct, input int depth, input int hot = 0,
                           input int barrier = 0);
    int start;
    longint start_cycle;
    err_pct = errors_pct;
    busy_pct = stall_pct;
    hot_pct = hot;
    barrier_pct = barrier;
    start = commands_sent;
    start_cycle = cycle;
    configure_namespaces();
    $display("phase %s: %0d commands, %0d%% errors, %0d%% stalls", name, count, errors_pct,
             stall_pct);
    while (commands_sent - start < count) begin
      if ((commands_sent - completed) < depth && free_slots.size() != 0) begin
        issue_command();
      end else begin
        @(posedge clk);
      end
      if ((commands_sent - start) % 500 == 0 && (commands_sent - completed) < depth) begin
        $display("  %0d sent, %0d completed, cycle %0d", commands_sent - start, completed, cycle);
      end
    end
    barrier_pct = 0;
    drain(200000);
    $display("phase %s done: %0d completed, %0d failed, %0d aborted, errors so far %0d", name,
             completed, failed_commands, aborts, errors);
    $display("phase %s rate: %0d cycles for %0d commands", name, cycle - start_cycle, count);
  endtask

  // Delete one SQ after another while commands of every SQ run
  task automatic run_delete(input int count);
    int start;
    err_pct = 2;
    busy_pct = 30;
    start = commands_sent;
    configure_namespaces();
    $display("phase delete: %0d commands, SQs deleted in turn", count);
    fork
      begin
        while (commands_sent - start < count) begin
          int sqid;
          repeat ($urandom_range(200, 2000)) @(posedge clk);
          sqid = $urandom_range(1, DeleteSqs);
          sq_deleting[sqid] = 1'b1;
          repeat ($urandom_range(50, 1500)) @(posedge clk);
          sq_deleting[sqid] = 1'b0;
        end
      end
      begin
        while (commands_sent - start < count) begin
          if ((commands_sent - completed) < 200 && free_slots.size() != 0) issue_command();
          else @(posedge clk);
        end
      end
    join
    drain(200000);
    $display("phase delete done: %0d completed, %0d ended for deletion (%0d cut after a piece, %0d taken out of a queue), %0d grants dropped, %0d granted free, %0d loads in arrival order, errors so far %0d",
             completed, deletions, cut_commands, scrubbed, dropped_grants, free_grants, loads_checked, errors);
    if (scrubbed == 0) fail("no waiting command was taken out of its namespace queue");
    if (cut_commands == 0) fail("no command was cut after issuing a piece");
    if (deletions == 0) fail("no command ended for SQ deletion");
    if (dropped_grants == 0) fail("no grant was dropped for a command ended for SQ deletion");
  endtask

  // Measure one-block pieces through the tracker with no stalls, one or all namespaces
  task automatic run_rate(input string name, input bit write, input bit spread);
    real per_piece;
    configure_namespaces();
    for (int n = 0; n < NUM_NS; n++) begin
      ns_cfg[n].valid = 1'b1;
      ns_cfg[n].lba_4k = 1'b0;
      ns_cfg[n].bucket_shift = 4'($clog2(CFG.num_bucket / NUM_NS));
    end
    err_pct = 0;
    busy_pct = 0;
    rate_choice = write ? 99 : 30;
    rate_pieces = 0;
    for (int c = 0; c < 2000; c++) begin
      rate_ns = spread ? (c % NUM_NS) : 0;
      while (!((commands_sent - completed) < 400 && free_slots.size() != 0)) @(posedge clk);
      issue_command();
    end
    drain(200000);
    rate_ns = -1;
    rate_choice = -1;
    per_piece = real'(last_piece - first_piece) / real'(rate_pieces - 1);
    $display("rate %s: %0d one-block pieces, %0.2f cycles per piece", name, rate_pieces, per_piece);
    if (spread && per_piece > 8.0)
      fail($sformatf("%s: %0.2f cycles per piece, above 8", name, per_piece));
  endtask

  initial begin
    int count;
    if (!$value$plusargs("cmds=%d", count)) count = 1500;
    errors = 0;
    cycle = 0;
    completed = 0;
    commands_sent = 0;
    flush_open = 0;
    window_bytes = 0;
    for (int n = 0; n < NUM_NS; n++) ahead_count[n] = 0;
    expect_second = -1;
    rate_ns = -1;
    rate_choice = -1;
    hot_pct = 0;
    barrier_pct = 0;
    for (int n = 0; n < NUM_NS; n++) begin
      barrier_state[n] = 0;
      atomic_live[n] = 0;
      multi_live[n] = 0;
      load_count[n] = 0;
      barrier_slot[n] = -1;
      barrier_seq[n] = 0;
    end
    ctx_send_valid = 1'b0;
    ctx_send = '0;
    ctx_valid = 1'b0;
    ctx = '0;
    adm_cmd = '0;
    err_pct = 0;
    busy_pct = 0;
    for (int s = 0; s < NUM_SLOT; s++) free_slots.push_back(s);
    for (int t = 0; t < NUM_TAG; t++) tags[t] = '{default: '0};
    configure_namespaces();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    if ($test$plusargs("rate")) begin
      run_rate("reads, one namespace", 1'b0, 1'b0);
      run_rate("writes, one namespace", 1'b1, 1'b0);
      run_rate("reads, every namespace", 1'b0, 1'b1);
      run_rate("writes, every namespace", 1'b1, 1'b1);
    end
    if ($test$plusargs("delete")) begin
      run_delete(count);
    end
    run_phase("clean", count, 0, 10, 120);
    run_phase("errors", count, 8, 25, 200);
    run_phase("stalls", count / 2, 3, 70, 400);
    run_phase("busy", count, 2, 5, 500);
    run_phase("hot", count, 2, 10, 200, 80);
    run_phase("barrier", count, 4, 10, 200, 60, 15);
    $display("barrier pieces %0d, lists %0d, failed lists %0d, failed checks %0d, later pieces held %0d",
             space_pieces, list_pieces, failed_lists, failed_checks, held_later);
    // A short run need not meet a failed list
    if (space_pieces == 0 || held_later == 0 || failed_checks == 0
        || (count >= 1000 && failed_lists == 0)) begin
      fail("the barrier phase held no later piece, or ran no barrier command, failed list or check");
    end

    $display("pieces %0d, flush pieces %0d, one-piece %0d, edge splits %0d, cancelled %0d",
             pieces_seen, flush_pieces, one_piece_splits, edge_splits, cancelled_pieces);
    $display("compares %0d, fused pairs %0d, miscompares %0d, lock checks %0d, barriers %0d",
             compares, caws, miscompares, lock_checks, barriers);
    $display("atomic granule-spanning writes %0d", atomic_writes);
    $display("credit reports %0d, %0d of them ahead of an older piece of another tenant",
             credits_reported, credits_passed);
    if (credits_reported != pieces_seen || credits_passed == 0) begin
      fail("credit reports do not match the pieces, or no report passed another tenant's piece");
    end
    if (errors == 0 && completed == commands_sent) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $error("timeout");
    $display("TEST FAILED (timeout)");
    $finish;
  end

  // No piece of a command loaded after an admitted barrier command locks before the barrier lowers
  // It stands after the test sequence so that no process that draws random numbers changes seed.
  always @(posedge clk) begin
    if (rst_n && dut.u_lock.u_gate.in_hold) begin
      int tag;
      int ns;
      tag = int'(dut.u_lock.u_gate.in_acq.tag);
      ns = int'(dut.u_lock.u_gate.in_acq.ns);
      if (barrier_slot[ns] >= 0 && tags[tag].slot >= 0
          && cmds[tags[tag].slot].load_seq > barrier_seq[ns]) begin
        held_later++;
      end
    end
    if (rst_n && dut.gnt_valid) begin
      int tag;
      int ns;
      tag = int'(dut.gnt_tag);
      ns = tags[tag].ns;
      if (barrier_slot[ns] >= 0 && tags[tag].slot >= 0
          && cmds[tags[tag].slot].load_seq > barrier_seq[ns]) begin
        fail($sformatf("tag %0d of slot %0d, loaded after barrier slot %0d, locks namespace %0d first",
                       tag, tags[tag].slot, barrier_slot[ns], ns));
      end
    end
  end

  // Drive the context broadcast from one process
  // Back-to-back commands lower and raise the valid line in one time step, and Verilator commits
  // the nonblocking writes of a task in source order, not run order. The issue task therefore sets
  // these variables with blocking writes, and only this block drives the port after time zero. The
  // block is placed last so that the processes above keep their random seeds.
  always @(ctx_send_valid, ctx_send) begin
    ctx_valid <= ctx_send_valid;
    ctx <= ctx_send;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
