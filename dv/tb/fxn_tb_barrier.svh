// Namespace barrier order at the media port, and tests of commands behind a barrier

  // Request of the media port that has no response yet
  class fxn_tb_order_request;
    int op;
    longint unsigned slba;
    int nlb;
    int barrier;
    int commands[$];
  endclass

  bit order_watch_on;
  int order_checked;
  int order_barriers;
  fxn_tb_order_request order_open[int];

  // Media requests of each barrier command sent and answered, by command id
  int order_sent[int];
  int order_answered[int];
  bit order_failed[int];
  longint unsigned order_first[int];
  longint unsigned order_last[int];

  // Media contents as the commands of one doorbell leave them in submission order
  bytes_t order_blocks[addr_t];
  bit order_uncorr[addr_t];

  // Write Zeroes without generated PI, Write Uncorrectable and deallocate raise the barrier
  function automatic bit order_is_barrier(fxn_tb_cmd cmd);
    if (!cmd.validated) return 0;
    case (cmd.opcode)
      OpWriteZeroes: return !cvs.generates_pi(cmd);
      OpWriteUncorr: return 1;
      OpDsm: return cmd.detail.deallocate;
      default: return 0;
    endcase
  endfunction

  // Media requests of a barrier command, none when its list fails its checks
  function automatic int order_expected(fxn_tb_cmd cmd);
    int count = 0;
    if (cmd.opcode != OpDsm) return 1;
    if (cmd.allows(StLbaRange) || cmd.allows(StDataTransfer) || cmd.allows(StPrpOffset)) return 0;
    foreach (cmd.detail.ranges[r]) count += int'((cmd.detail.ranges[r].blocks + MediaMaxBlocks - 1) / MediaMaxBlocks);
    return count;
  endfunction

  // A barrier command is over once every request it sends has its response
  // After a response other than OK no further request is sent, so the ones out are its last.
  function automatic bit order_finished(fxn_tb_cmd cmd);
    int sent = order_sent.exists(cmd.id) ? order_sent[cmd.id] : 0;
    int answered = order_answered.exists(cmd.id) ? order_answered[cmd.id] : 0;
    if (cmd.done) return 1;
    if (answered < sent) return 0;
    return sent >= order_expected(cmd) || (order_failed.exists(cmd.id) && order_failed[cmd.id]);
  endfunction

  // Why a media request of cmd breaks the barrier of another command, or "" when it does not
  function automatic string order_conflict(fxn_tb_cmd cmd);
    foreach (env.outstanding[key]) begin
      fxn_tb_cmd barrier = env.outstanding[key];
      if (barrier == cmd || !order_is_barrier(barrier) || barrier.ns_index != cmd.ns_index) continue;
      if (order_finished(barrier)) continue;
      if (order_sent.exists(barrier.id) && order_sent[barrier.id] > 0)
        return $sformatf("while %s is at the media, from its first request at cycle %0d", barrier.describe(),
                         order_first[barrier.id]);
      if (barrier.sqid == cmd.sqid && barrier.sq_position < cmd.sq_position)
        return $sformatf("before the last media response of %s, which was submitted ahead of it", barrier.describe());
    end
    return "";
  endfunction

  // Barrier command that a write zeroes, write uncorrectable or deallocate request belongs to
  // Barrier commands of a namespace run one at a time in arrival order, so the oldest that
  // matches and has requests left is taken.
  function automatic fxn_tb_cmd order_barrier_of(int op, int ns, longint unsigned slba, int nlb);
    fxn_tb_cmd found = null;
    foreach (env.outstanding[key]) begin
      fxn_tb_cmd cmd = env.outstanding[key];
      bit match = 0;
      if (!order_is_barrier(cmd) || cmd.ns_index != ns) continue;
      if (order_sent.exists(cmd.id) && order_sent[cmd.id] >= order_expected(cmd)) continue;
      case (op)
        MediaWriteZeroes: match = cmd.opcode == OpWriteZeroes && slba == cmd.slba && nlb == cmd.nlb;
        MediaWriteUncorr: match = cmd.opcode == OpWriteUncorr && slba == cmd.slba && nlb == cmd.nlb;
        MediaDeallocate:
        if (cmd.opcode == OpDsm)
          foreach (cmd.detail.ranges[r]) if (cvs.deallocate_part(slba, nlb, cmd.detail.ranges[r])) match = 1;
        default: ;
      endcase
      if (match && (found == null || cmd.id < found.id)) found = cmd;
    end
    return found;
  endfunction

  // Commands that a media read or write may belong to
  function automatic void order_candidates(int op, int ns, longint unsigned slba, int nlb, ref int ids[$]);
    longint unsigned last = slba + nlb;
    foreach (env.outstanding[key]) begin
      fxn_tb_cmd cmd = env.outstanding[key];
      bit match = 0;
      if (!cmd.validated || cmd.ns_index != ns || order_is_barrier(cmd)) continue;
      case (cmd.opcode)
        OpRead, OpCompare, OpVerify: match = op == MediaRead && slba >= cmd.slba && last <= cmd.slba + cmd.nlb;
        OpWrite, OpWriteZeroes: match = op == MediaWrite && slba >= cmd.slba && last <= cmd.slba + cmd.nlb;
        OpCopy: begin
          if (op == MediaWrite) match = slba >= cmd.slba && last < cmd.slba + cmd.detail.total_blocks;
          if (op == MediaRead)
            foreach (cmd.detail.ranges[r])
            if (slba >= cmd.detail.ranges[r].slba && last < cmd.detail.ranges[r].slba + cmd.detail.ranges[r].blocks)
              match = 1;
        end
        default: ;
      endcase
      if (match) ids.push_back(cmd.id);
    end
  endfunction

  function automatic string order_op_name(int op);
    case (op)
      MediaRead: return "read";
      MediaWrite: return "write";
      MediaWriteZeroes: return "write zeroes";
      MediaWriteUncorr: return "write uncorrectable";
      MediaDeallocate: return "deallocate";
      default: return $sformatf("operation %0d", op);
    endcase
  endfunction

  // Take one media request
  function automatic void order_request(int tag, int op, int ns, longint unsigned slba, int nlb);
    fxn_tb_order_request request = new();
    string where = $sformatf("media %s of namespace %0d LBA %0d+%0d", order_op_name(op), ns + 1, slba, nlb + 1);
    request.op = op;
    request.slba = slba;
    request.nlb = nlb;
    request.barrier = -1;
    if (op inside {MediaWriteZeroes, MediaWriteUncorr, MediaDeallocate}) begin
      fxn_tb_cmd barrier = order_barrier_of(op, ns, slba, nlb);
      string reason;
      if (barrier == null) return;
      reason = order_conflict(barrier);
      if (reason != "") env.fail($sformatf("%s of %s sent %s", where, barrier.describe(), reason));

      // Its first request meets no read or write of the namespace
      if (!order_sent.exists(barrier.id) || order_sent[barrier.id] == 0) begin
        order_first[barrier.id] = env.cycle;
        foreach (order_open[t])
        if (order_open[t].barrier < 0 && order_open[t].commands.size() > 0 &&
            env.commands[order_open[t].commands[0]].ns_index == ns) begin
          env.fail($sformatf("first %s of %s sent while the media %s of LBA %0d+%0d of %s has no response", where,
                             barrier.describe(), order_op_name(order_open[t].op), order_open[t].slba,
                             order_open[t].nlb + 1, env.commands[order_open[t].commands[0]].describe()));
          break;
        end
        order_sent[barrier.id] = 0;
        order_answered[barrier.id] = 0;
        order_failed[barrier.id] = 0;
      end
      order_sent[barrier.id]++;
      request.barrier = barrier.id;
      order_open[tag] = request;
      return;
    end
    if (!(op inside {MediaRead, MediaWrite})) return;

    // A read or write breaks the order only when every command it may belong to does
    order_candidates(op, ns, slba, nlb, request.commands);
    if (request.commands.size() == 0) return;
    order_checked++;
    begin
      string reason = "";
      bit every = 1;
      foreach (request.commands[i]) begin
        string one = order_conflict(env.commands[request.commands[i]]);
        if (one == "") every = 0;
        else if (reason == "") reason = $sformatf("of %s sent %s", env.commands[request.commands[i]].describe(), one);
      end
      if (every) env.fail($sformatf("%s %s", where, reason));
    end
    order_open[tag] = request;
  endfunction

  // Take one media response
  function automatic void order_response(int tag, int status);
    fxn_tb_order_request request;
    if (!order_open.exists(tag)) return;
    request = order_open[tag];
    order_open.delete(tag);
    if (request.barrier < 0) return;
    order_answered[request.barrier]++;
    if (status != MediaOk) order_failed[request.barrier] = 1;
    if (order_answered[request.barrier] == order_sent[request.barrier] && order_finished(env.commands[request.barrier])) begin
      order_last[request.barrier] = env.cycle;
      order_barriers++;
      env.note($sformatf("%s at the media from cycle %0d to %0d, %0d requests", env.commands[request.barrier].describe(),
                         order_first[request.barrier], env.cycle, order_sent[request.barrier]));
    end
  endfunction

  // Watch the media port from the test's own process
  // A static process would draw the seeds of the processes declared after it and change every
  // test, so the watch is forked by the tests that use it.
  task automatic media_order_watch();
    /*verilator no_inline_task*/
    forever begin
      @(posedge clk);
      if (!rst_n) order_open.delete();
      if (!rst_n || !order_watch_on) continue;
      if (med_rsp_valid && med_rsp_ready) order_response(med_rsp_tag, med_rsp_status);
      if (med_req_valid && med_req_ready) order_request(med_req_tag, med_req_op, med_req_ns, med_req_slba, med_req_nlb);
    end
  endtask

  task automatic media_order_start();
    /*verilator no_inline_task*/
    if (order_watch_on) return;
    order_watch_on = 1;
    fork
      media_order_watch();
    join_none
  endtask

  // Start the in-order store from the media as it stands
  function automatic void order_begin();
    order_blocks = env.media_blocks;
    order_uncorr = env.media_uncorr;
  endfunction

  // Change the in-order store as a command that succeeds changes the media
  function automatic void order_apply(fxn_tb_cmd cmd);
    if (!cmd.validated || !cmd.allows(StSuccess)) return;
    case (cmd.opcode)
      OpWrite:
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        addr_t key = env.block_key(cmd.ns_index, cmd.slba + b);
        order_blocks[key] = cmd.write_image[b];
        order_uncorr.delete(key);
      end
      OpWriteZeroes:
      for (int unsigned b = 0; b <= cmd.nlb; b++) begin
        addr_t key = env.block_key(cmd.ns_index, cmd.slba + b);
        bytes_t image = new[cmd.block_bytes + cmd.media_md];
        if (cvs.generates_pi(cmd)) image = cvs.zero_image(cmd, b);
        else foreach (image[i]) image[i] = 8'h00;
        order_blocks[key] = image;
        order_uncorr.delete(key);
      end
      OpWriteUncorr:
      for (int unsigned b = 0; b <= cmd.nlb; b++) order_uncorr[env.block_key(cmd.ns_index, cmd.slba + b)] = 1;
      OpDsm:
      if (cmd.detail.deallocate)
        foreach (cmd.detail.ranges[r])
        for (longint unsigned b = 0; b < cmd.detail.ranges[r].blocks; b++) begin
          addr_t key = env.block_key(cmd.ns_index, cmd.detail.ranges[r].slba + b);
          order_blocks.delete(key);
          order_uncorr.delete(key);
        end
      default: ;
    endcase
  endfunction

  // Submit without a doorbell, predicted on the in-order store, and check the status that the
  // model predicts against the one the test expects
  task automatic order_submit(fxn_tb_cmd cmd, bit [14:0] status);
    /*verilator no_inline_task*/
    bytes_t blocks[addr_t] = env.media_blocks;
    bit uncorr[addr_t] = env.media_uncorr;
    env.media_blocks = order_blocks;
    env.media_uncorr = order_uncorr;
    submit(cmd, 0);
    env.media_blocks = blocks;
    env.media_uncorr = uncorr;
    order_apply(cmd);
    if (!cmd.allows(status) || cmd.allowed.size() != 1)
      env.fail($sformatf("model predicts %s for %s in submission order, the test expects %s", cmd.allowed_text(),
                         cmd.describe(), status_name(status)));
  endtask

  function automatic string image_state(bytes_t image);
    foreach (image[i]) if (image[i] != 0) return "written";
    return "zero";
  endfunction

  function automatic string order_state(addr_t key);
    if (order_uncorr.exists(key)) return "uncorrectable";
    if (!order_blocks.exists(key)) return "deallocated";
    return image_state(order_blocks[key]);
  endfunction

  function automatic string media_state(addr_t key);
    if (env.media_uncorr.exists(key)) return "uncorrectable";
    if (!env.media_blocks.exists(key)) return "deallocated";
    return image_state(env.media_blocks[key]);
  endfunction

  // Compare the media with the in-order store, block by block
  function automatic void order_compare(string what);
    addr_t keys[$];
    int reported = 0;
    foreach (order_blocks[key]) keys.push_back(key);
    foreach (env.media_blocks[key]) if (!order_blocks.exists(key)) keys.push_back(key);
    foreach (order_uncorr[key]) if (!order_blocks.exists(key) && !env.media_blocks.exists(key)) keys.push_back(key);
    foreach (env.media_uncorr[key])
    if (!order_blocks.exists(key) && !env.media_blocks.exists(key) && !order_uncorr.exists(key)) keys.push_back(key);
    foreach (keys[k]) begin
      addr_t key = keys[k];
      string expected = order_state(key);
      string seen = media_state(key);
      bit same = expected == seen;
      if (same && seen inside {"written", "zero"}) same = env.same_bytes(env.media_blocks[key], order_blocks[key]);
      if (!same && reported < 4) begin
        env.fail($sformatf("%s: media block %0d of namespace %0d is %s, and %s in submission order%s", what,
                           key & 64'h00FF_FFFF_FFFF_FFFF, (key >> 56) + 1, seen, expected,
                           (expected == seen) ? ", with other data" : ""));
        reported++;
      end
    end
    env.note($sformatf("%s: %0d media blocks match submission order%s", what, keys.size(),
                       (reported > 0) ? ", but not every one" : ""));
  endfunction

  // Blocks with new data and no uncorrectable flag
  function automatic void order_fresh(int unsigned ns, longint unsigned lba, int unsigned count, bit pi = 0);
    if (pi) env.preload_pi_blocks(ns, lba, count);
    else env.preload_blocks(ns, lba, count);
    for (int unsigned b = 0; b < count; b++) env.media_uncorr.delete(env.block_key(ns, lba + b));
  endfunction

  // Dataset Management with AD set: one-block ranges from spread, then count blocks at lba
  function automatic fxn_tb_cmd order_dsm(int unsigned nsid, longint unsigned spread, longint unsigned lba,
                                          int unsigned count, int unsigned extra = 255);
    fxn_tb_source_range ranges[$];
    for (int i = 0; i < extra; i++) ranges.push_back(cvs.source_range(spread + 2 * i, 1));
    ranges.push_back(cvs.source_range(lba, count));
    return make_dsm(1, nsid, ranges);
  endfunction

  // Dataset Management of 256 ranges, then a Write of the last range's first block
  task automatic test_barrier_dsm_write();
    /*verilator no_inline_task*/
    fxn_tb_cmd dsm;
    fxn_tb_cmd cmd;
    fxn_tb_source_range ranges[$];
    basic_setup();
    media_order_start();
    order_fresh(0, 1500, 8);

    env.note("deallocate of 256 ranges, the last of LBA 1500 to 1507, and a Write of LBA 1500 behind it in one doorbell");
    order_begin();
    dsm = order_dsm(1, 3000, 1500, 8);
    order_submit(dsm, StSuccess);
    cmd = make_io(1, OpWrite, 1, 1500, 0);
    order_submit(cmd, StSuccess);
    ring_sq(1);
    wait_idle(30000);
    order_compare("Write behind the deallocate");

    // Only the status and the media are fixed here, since such a command raises no barrier
    env.note("deallocate with a range past NSZE, and a Read of its first range behind it in one doorbell");
    order_fresh(0, 1500, 8);
    order_begin();
    ranges.push_back(cvs.source_range(1500, 8));
    ranges.push_back(cvs.source_range(4090, 8));
    dsm = make_dsm(1, 1, ranges);
    order_submit(dsm, StLbaRange);
    cmd = make_io(1, OpRead, 1, 1500, 7);
    order_submit(cmd, StSuccess);
    ring_sq(1);
    wait_idle(20000);
    order_compare("Read behind a deallocate past NSZE");
    env.note($sformatf("%0d media reads and writes checked against %0d barrier commands", order_checked, order_barriers));
  endtask

  // Three Reads, a barrier command on LBA 540 to 547, then two Reads and three Writes of 4 blocks
  // from LBA 1000, all in one doorbell
  task automatic barrier_behind_round(int kind);
    /*verilator no_inline_task*/
    string names[4] = '{"Write Zeroes", "Write Uncorrectable", "deallocate past NSZE", "deallocate"};
    fxn_tb_cmd cmd;
    fxn_tb_source_range ranges[$];
    env.note($sformatf("three Reads, a %s of LBA 540 to 547, two Reads and three Writes in one doorbell", names[kind]));
    order_fresh(0, 500, 64);
    order_fresh(0, 1000, 32);
    order_begin();
    for (int i = 0; i < 3; i++) begin
      cmd = make_io(1, OpRead, 1, 516 + 8 * i, 7);
      order_submit(cmd, StSuccess);
    end
    case (kind)
      0: begin
        cmd = make_blocks(1, OpWriteZeroes, 1, 540, 7);
        order_submit(cmd, StSuccess);
      end
      1: begin
        cmd = make_blocks(1, OpWriteUncorr, 1, 540, 7);
        order_submit(cmd, StSuccess);
      end
      2: begin
        ranges.push_back(cvs.source_range(540, 8));
        ranges.push_back(cvs.source_range(4095, 2));
        cmd = make_dsm(1, 1, ranges);
        order_submit(cmd, StLbaRange);
        cmd = make_io(1, OpRead, 1, 540, 7);
        order_submit(cmd, StSuccess);
      end
      default: begin
        ranges.push_back(cvs.source_range(540, 8));
        cmd = make_dsm(1, 1, ranges);
        order_submit(cmd, StSuccess);
      end
    endcase
    for (int i = 0; i < 2; i++) begin
      cmd = make_io(1, OpRead, 1, 1000 + 4 * i, 3);
      order_submit(cmd, StSuccess);
    end
    for (int i = 0; i < 3; i++) begin
      cmd = make_io(1, OpWrite, 1, 1008 + 4 * i, 3);
      order_submit(cmd, StSuccess);
    end
    ring_sq(1);
    wait_idle(30000);
    order_compare(names[kind]);
  endtask

  task automatic test_barrier_reads_writes();
    /*verilator no_inline_task*/
    basic_setup();
    media_order_start();
    for (int kind = 0; kind < 4; kind++) barrier_behind_round(kind);
    env.note($sformatf("%0d media reads and writes checked against %0d barrier commands", order_checked, order_barriers));
  endtask

  // One barrier command and one command of another kind behind it in one doorbell
  // Namespace 2 has 512-byte blocks with 8 bytes of Type 1 metadata, DULBE set and granules of 8
  // blocks. The barrier command covers 8 blocks from base, and the command behind it 8 blocks
  // from base + 4, or from base + 32 apart from it. The deallocate has 63 one-block ranges
  // elsewhere ahead of its range, so that its list takes long to check.
  task automatic barrier_matrix_round(int barrier, int follower, bit overlap);
    /*verilator no_inline_task*/
    string barrier_names[3] = '{"Write Zeroes", "Write Uncorrectable", "deallocate"};
    string follower_names[4] = '{"Read", "Write", "Verify", "Write Zeroes with PRACT"};
    longint unsigned base = 64 * (8 * barrier + 2 * follower + overlap);
    longint unsigned first = overlap ? base + 4 : base + 32;
    bit [14:0] status = StSuccess;
    fxn_tb_cmd cmd;
    env.note($sformatf("%s of LBA %0d to %0d, then a %s of LBA %0d to %0d in one doorbell", barrier_names[barrier],
                       base, base + 7, follower_names[follower], first, first + 7));
    order_fresh(1, base, 64, 1);
    order_begin();
    case (barrier)
      0: cmd = make_blocks(1, OpWriteZeroes, 2, base, 7);
      1: cmd = make_blocks(1, OpWriteUncorr, 2, base, 7);
      default: cmd = order_dsm(2, 4096, base, 8, 63);
    endcase
    order_submit(cmd, StSuccess);

    // A Read or Verify of the changed blocks sees them as the barrier command left them
    if (overlap && follower inside {0, 2}) status = (barrier == 1) ? StUnrecoveredRead : (barrier == 2) ? StDeallocated : StSuccess;
    case (follower)
      0: cmd = make_io(1, OpRead, 2, first, 7);
      1: cmd = make_io(1, OpWrite, 2, first, 7);
      2: cmd = make_blocks(1, OpVerify, 2, first, 7);
      default: begin
        cmd = make_blocks(1, OpWriteZeroes, 2, first, 7, 0, 4'b1000);
        cmd.cdw15 = {16'hFFFF, 16'h3C5A};
      end
    endcase
    order_submit(cmd, status);
    ring_sq(1);
    wait_idle(30000);
    order_compare($sformatf("%s behind a %s", follower_names[follower], barrier_names[barrier]));
  endtask

  task automatic test_barrier_matrix();
    /*verilator no_inline_task*/
    basic_setup();
    set_namespace(1, 0, 8, 0, 0, 8192, 1);
    set_protection(1, 1);
    set_atomicity(1, 3, 0);
    media_order_start();
    for (int barrier = 0; barrier < 3; barrier++)
    for (int follower = 0; follower < 4; follower++)
    for (int overlap = 0; overlap < 2; overlap++) barrier_matrix_round(barrier, follower, overlap);
    env.note($sformatf("%0d media reads and writes checked against %0d barrier commands", order_checked, order_barriers));
  endtask
