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
  localparam int CANCEL_SLACK = 8;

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
    CMD_ABORT
  } cmd_kind_t;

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
  logic adm_cmd_valid;
  logic adm_cmd_ready;
  adm_cmd_t adm_cmd;
  logic win_release_valid;
  bytes_t win_release_bytes;
  logic piece_valid;
  logic piece_ready;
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

  fxn_track #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .adm_cmd_valid(adm_cmd_valid),
      .adm_cmd_ready(adm_cmd_ready),
      .adm_cmd(adm_cmd),
      .win_release_valid(win_release_valid),
      .win_release_bytes(win_release_bytes),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .dmov_evt_valid(dmov_evt_valid),
      .dmov_evt_ready(dmov_evt_ready),
      .dmov_evt(dmov_evt),
      .med_cmd_valid(med_cmd_valid),
      .med_cmd_ready(med_cmd_ready),
      .med_cmd(med_cmd),
      .media_evt_valid(media_evt_valid),
      .media_evt_ready(media_evt_ready),
      .media_evt(media_evt),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl(cpl)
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
  int one_piece_splits;
  int flush_open;
  int edge_splits;
  bit release_due;
  int unsigned release_bytes;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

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
        && (cmds[slot].blocks <= cap)) begin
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
    choice = $urandom_range(0, 99);
    // Keep one flush open at a time, because media commands carry no slot
    if (flush_open != 0 && choice >= 4 && choice < 12) choice = 20;
    do ns = $urandom_range(0, NUM_NS - 1); while (!ns_cfg[ns].valid);
    cmds[slot].ns = ns;
    cmds[slot].tenant = ns_cfg[ns].tenant;
    if (choice < 4) begin
      cmds[slot].kind = CMD_ABORT;
    end else if (choice < 8) begin
      cmds[slot].kind = CMD_FLUSH;
    end else if (choice < 12) begin
      cmds[slot].kind = CMD_FLUSH_ALL;
      cmds[slot].ns = 0;
      cmds[slot].tenant = $urandom_range(0, 4);
    end else if (choice < 56) begin
      cmds[slot].kind = CMD_READ;
    end else begin
      cmds[slot].kind = CMD_WRITE;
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
    cmds[slot].slba = ($urandom_range(0, 3) == 0) ? {$urandom(), $urandom()} :
        longint'($urandom_range(0, 4000));
    cmds[slot].fua = $urandom_range(0, 1);
    cmds[slot].lr = $urandom_range(0, 1);
    cmds[slot].bytes = (cmds[slot].kind == CMD_READ || cmds[slot].kind == CMD_WRITE)
        ? cmds[slot].blocks * (ns_cfg[ns].lba_4k ? 4096 : 512) : 0;
    cmds[slot].fail_offset = -1;
    if (cmds[slot].kind == CMD_FLUSH || cmds[slot].kind == CMD_FLUSH_ALL) flush_open++;
    expected[slot].delete();
    if (cmds[slot].kind == CMD_READ || cmds[slot].kind == CMD_WRITE) begin
      plan_pieces(slot);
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
    case (cmds[slot].kind)
      CMD_WRITE: next.opcode = OPC_WRITE;
      CMD_FLUSH: next.opcode = OPC_FLUSH;
      CMD_FLUSH_ALL: begin
        next.opcode = OPC_FLUSH;
        next.nsid   = 32'hFFFF_FFFF;
      end
      default:   next.opcode = OPC_READ;
    endcase
    ctx_valid <= 1'b1;
    ctx <= next;
    @(posedge clk);
    ctx_valid <= 1'b0;

    entry = '0;
    entry.slot = slot_t'(slot);
    entry.abort = (cmds[slot].kind == CMD_ABORT);
    entry.sqid = qid_t'($urandom_range(1, 8));
    entry.ns = ns_t'(cmds[slot].ns);
    entry.tenant = tenant_t'(cmds[slot].tenant);
    entry.bytes = cmds[slot].bytes;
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

  // Data mover model: credit stalls, then landed and host-done events
  always @(posedge clk) begin
    piece_ready <= ($urandom_range(0, 99) >= busy_pct);
    if (rst_n && piece_valid && piece_ready) begin
      int slot;
      int tag;
      exp_piece_t item;
      timed_evt_t plan;
      slot = int'(piece.slot);
      tag  = int'(piece.tag);
      pieces_seen++;
      if (!cmds[slot].busy) begin
        fail($sformatf("piece for idle slot %0d", slot));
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
        if (piece.op != ((cmds[slot].kind == CMD_WRITE) ? POP_WRITE : POP_READ)) begin
          fail("piece op wrong");
        end
      end
      cmds[slot].issued++;
      if (cmds[slot].failed) cmds[slot].after_fail++;
      if (tags[tag].busy) fail($sformatf("tag %0d reused while busy", tag));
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
      plan.due = cycle + $urandom_range(2, 120);
      plan.evt.tag = tag_t'(tag);
      plan.evt.kind = (piece.op == POP_WRITE) ? PEV_WR_LANDED : PEV_HOST_DONE;
      plan.evt.status = maybe_error();
      tags[tag].host_status = plan.evt.status;
      dmov_plan.push_back(plan);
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

  // Media model: check commands and plan their responses
  always @(posedge clk) begin
    med_cmd_ready <= ($urandom_range(0, 99) >= busy_pct);
    if (rst_n && med_cmd_valid && med_cmd_ready) begin
      int tag;
      int slot;
      timed_evt_t plan;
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
      end else if (!tags[tag].busy) begin
        fail($sformatf("media command for idle tag %0d", tag));
      end else begin
        if (med_cmd.op != tags[tag].op) fail($sformatf("tag %0d media op wrong", tag));
        if (tags[tag].media_sent) fail($sformatf("tag %0d sent to the media twice", tag));
        if (tags[tag].op == POP_WRITE && !(tags[tag].landed && !is_error(
                tags[tag].host_status
            ))) begin
          fail($sformatf("tag %0d write sent before its data landed", tag));
        end
        if (med_cmd.slba != tags[tag].slba || int'(med_cmd.nlb) != tags[tag].nblk - 1
            || int'(med_cmd.ns) != tags[tag].ns || med_cmd.fua != tags[tag].fua
            || med_cmd.lr != tags[tag].lr || med_cmd.deac) begin
          fail($sformatf("tag %0d media command fields wrong", tag));
        end
      end
      tags[tag].media_sent = 1'b1;
      plan.due = cycle + $urandom_range(2, 160);
      plan.evt.tag = tag_t'(tag);
      plan.evt.kind = PEV_MEDIA_DONE;
      plan.evt.status = maybe_error();
      tags[tag].media_status = plan.evt.status;
      media_plan.push_back(plan);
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

  // Finish a piece in the model when its last event is taken
  task automatic note_event(input piece_evt_t event_in);
    int tag;
    int slot;
    bit finished;
    status_t status;
    tag = int'(event_in.tag);
    slot = tags[tag].slot;
    finished = 1'b0;
    case (event_in.kind)
      PEV_WR_LANDED: begin
        tags[tag].landed = 1'b1;
        if (is_error(event_in.status)) begin
          finished = 1'b1;
          status   = event_in.status;
        end
      end
      PEV_HOST_DONE: begin
        tags[tag].host_done = 1'b1;
        finished = tags[tag].media_done;
        status = is_error(tags[tag].media_status) ? tags[tag].media_status : event_in.status;
      end
      default: begin
        tags[tag].media_done = 1'b1;
        finished = (tags[tag].op != POP_READ) || tags[tag].host_done;
        status = (tags[tag].op == POP_READ && !is_error(event_in.status)) ? tags[tag].host_status :
            event_in.status;
      end
    endcase
    if (finished) begin
      tags[tag].busy = 1'b0;
      cmds[slot].finished++;
      if (is_error(
              status
          ) && (!cmds[slot].failed || tags[tag].offset < cmds[slot].fail_offset)) begin
        cmds[slot].failed = 1'b1;
        cmds[slot].fail_offset = tags[tag].offset;
        cmds[slot].fail_status = status;
      end
    end
  endtask

  // Check every completion against the model
  always @(posedge clk) begin
    cpl_ready <= ($urandom_range(0, 99) >= busy_pct);
    if (rst_n && release_due) begin
      if (!win_release_valid || win_release_bytes != release_bytes) begin
        fail($sformatf(
             "window release missing or wrong (%0d, expected %0d)", win_release_bytes, release_bytes
             ));
      end
    end else if (rst_n && win_release_valid) begin
      fail("window release without a completion");
    end
    release_due <= 1'b0;
    if (rst_n && cpl_valid && cpl_ready) begin
      int slot;
      status_t want;
      slot = int'(cpl.slot);
      if (!cmds[slot].busy) begin
        fail($sformatf("completion for idle slot %0d", slot));
      end else begin
        want = STATUS_SUCCESS;
        if (cmds[slot].kind == CMD_ABORT) begin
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
        release_due   <= 1'b1;
        release_bytes <= cmds[slot].bytes;
        cmds[slot].busy = 1'b0;
        if (cmds[slot].kind == CMD_FLUSH || cmds[slot].kind == CMD_FLUSH_ALL) flush_open--;
        free_slots.push_back(slot);
        completed++;
      end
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
  endtask

  task automatic run_phase(input string name, input int count, input int errors_pct,
                           input int stall_pct, input int depth);
    int start;
    longint start_cycle;
    err_pct = errors_pct;
    busy_pct = stall_pct;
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
    drain(200000);
    $display("phase %s done: %0d completed, %0d failed, %0d aborted, errors so far %0d", name,
             completed, failed_commands, aborts, errors);
    $display("phase %s rate: %0d cycles for %0d commands", name, cycle - start_cycle, count);
  endtask

  initial begin
    int count;
    if (!$value$plusargs("cmds=%d", count)) count = 1500;
    errors = 0;
    cycle = 0;
    completed = 0;
    commands_sent = 0;
    flush_open = 0;
    release_due = 1'b0;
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

    run_phase("clean", count, 0, 10, 120);
    run_phase("errors", count, 8, 25, 200);
    run_phase("stalls", count / 2, 3, 70, 400);
    run_phase("busy", count, 2, 5, 500);

    $display("pieces %0d, flush pieces %0d, one-piece %0d, edge splits %0d, cancelled %0d",
             pieces_seen, flush_pieces, one_piece_splits, edge_splits, cancelled_pieces);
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

endmodule
