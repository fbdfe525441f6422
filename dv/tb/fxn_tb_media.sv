// Media backend model

module fxn_tb_media
  import fxn_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         instance_rst_n,
    input  logic         drain_port,
    input  logic         drain_req,
    output logic         drain_ack,
    input  logic         req_valid,
    output logic         req_ready,
    input  logic [  8:0] req_tag,
    input  logic [  3:0] req_op,
    input  logic [  4:0] req_ns,
    input  logic [ 63:0] req_slba,
    input  logic [ 15:0] req_nlb,
    input  logic         req_fua,
    input  logic         req_lr,
    input  logic         req_deac,
    output logic         rsp_valid,
    input  logic         rsp_ready,
    output logic [  8:0] rsp_tag,
    output logic [  3:0] rsp_status,
    input  logic         wr_tvalid,
    output logic         wr_tready,
    input  logic [511:0] wr_tdata,
    input  logic [ 63:0] wr_tmeta,
    input  logic [  8:0] wr_tid,
    input  logic         wr_tlast,
    input  logic         wr_tuser_abort,
    output logic         rd_tvalid,
    input  logic         rd_tready,
    output logic [511:0] rd_tdata,
    output logic [ 63:0] rd_tmeta,
    output logic [  8:0] rd_tid,
    output logic         rd_tlast,
    output logic [ 15:0] rd_tuser_blk,
    output logic         rd_tuser_dealloc,
    output logic         rd_tuser_uncorr
);

  // Environment of the instance, which a bench of several instances sets for each one
  fxn_tb_env env = fxn_tb_pkg::env;

  localparam int TagCount = 512;
  // Deallocate requests of one command that may be outstanding together
  localparam int MediaDeallocateLimit = 16;

  // Outstanding requests by tag
  bit busy[TagCount];
  int op[TagCount];
  int ns[TagCount];
  longint unsigned slba[TagCount];
  int nlb[TagCount];
  int fault[TagCount];
  longint unsigned ready_at[TagCount];
  int blocks_left[TagCount][$];
  int packets_sent[TagCount];

  // Write stream order and assembly
  int write_order[$];
  int write_beat;
  bytes_t write_images[$];

  // Responses waiting
  int response_tag[$];
  int response_status[$];
  longint unsigned response_at[$];

  // Read stream packet in flight
  bit packet_open;
  int packet_tag;
  int packet_block;
  int packet_beat;
  bytes_t packet_image;
  bit packet_dealloc;
  bit packet_uncorr;
  int read_tags[$];

  // Shortage window
  // With shortage_carry set, bytes past the limit are carried into the next window, so one
  // request larger than the limit can't take a whole window of its own.
  longint unsigned window_start;
  longint unsigned window_bytes;
  bit shortage_carry;

  // Drain of the instance's old requests
  bit drain_seen;
  bit draining;
  bit drain_keep_reads;
  bit packet_cut;
  longint unsigned drain_ack_at;
  int since_release;
  int drains;
  int drain_dropped;

  // Service order of ready reads
  // With +media_order=oldest the read stream starts the packets of the earliest accepted read
  // whose data is ready, the order that the wait bound of media issue assumes. Otherwise it picks
  // among the ready reads at random, which the port allows but the bound does not cover. The
  // blocks of one read go in any order in both cases. Each read's ready time and each write's
  // response time can take a draw of extra cycles of its own.
  bit order_known;
  bit oldest_first;
  int read_jitter;
  int write_jitter;

  // A test may hold the request port low in stretches of 5 to request_stall_max cycles
  int request_stall_max;
  longint unsigned request_stall_until;

  // A test may keep the drain acknowledge high for drain_ack_hold cycles after the request falls
  int drain_ack_hold;
  longint unsigned ack_release_at;

  // Read the order at the first request, not in an initial block, because a new process would
  // shift the random seeds of the processes declared after it and change every run
  function automatic void read_order();
    string order = "free";
    order_known = 1;
    void'($value$plusargs("media_order=%s", order));
    if (!$value$plusargs("media_read_jitter=%d", read_jitter)) read_jitter = 0;
    if (!$value$plusargs("media_write_jitter=%d", write_jitter)) write_jitter = 0;
    oldest_first = (order == "oldest") || (order == "seed" && $urandom_range(0, 1) == 1);
    if (order != "free" && order != "oldest" && order != "seed")
      env.fail($sformatf("media_order=%s is not free, oldest or seed", order));
    if (order != "free" || read_jitter > 0 || write_jitter > 0)
      $display("media model: ready reads served %s, read ready time jitter up to %0d cycles, write response jitter up to %0d cycles",
               oldest_first ? "oldest accepted first" : "in random order", read_jitter, write_jitter);
  endfunction

  // Counters
  longint unsigned read_beats;
  longint unsigned write_beats;
  int outstanding_count;
  int most_deallocates;

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic int block_bytes_of(int ns_index);
    return env.namespaces[ns_index].block_bytes();
  endfunction

  function automatic int md_bytes_of(int ns_index);
    return env.namespaces[ns_index].md_bytes;
  endfunction

  // Metadata lane of a beat: the last M/8 beats of a packet carry metadata bytes in order
  function automatic int meta_slot(int ns_index, int beat);
    int first = block_bytes_of(ns_index) / 64 - md_bytes_of(ns_index) / 8;
    return (beat >= first) ? beat - first : -1;
  endfunction

  // Accept one request
  function automatic void accept(int tag, int kind, int ns_index, longint unsigned first,
                                 int count_minus_one, bit fua, bit limited_retry, bit deac);
    fxn_tb_namespace space = env.namespaces[ns_index];
    if (!order_known) read_order();
    if (busy[tag]) env.fail($sformatf("media tag %0d reused while outstanding", tag));
    if (!(kind inside {MediaRead, MediaWrite, MediaFlush, MediaWriteZeroes, MediaWriteUncorr,
                       MediaDeallocate}))
      env.fail($sformatf("media request tag %0d with operation %0d", tag, kind));
    if (!space.valid) env.fail($sformatf("media request tag %0d to invalid namespace %0d", tag, ns_index + 1));
    if (kind != MediaFlush && first + count_minus_one >= space.nsze)
      env.fail($sformatf("media request tag %0d, blocks %0d to %0d past NSZE %0d", tag, first,
                         first + count_minus_one, space.nsze));
    if (!env.media_request_expected(kind, ns_index, first, count_minus_one, fua, limited_retry, deac))
      env.fail($sformatf("media operation %0d on namespace %0d blocks %0d+%0d (FUA %0d, LR %0d, deac %0d) matches no command",
                         kind, ns_index + 1, first, count_minus_one + 1, fua, limited_retry, deac));
    check_barrier(tag, kind, ns_index);
    busy[tag] = 1;
    outstanding_count++;
    op[tag] = kind;
    ns[tag] = ns_index;
    slba[tag] = first;
    nlb[tag] = count_minus_one;
    fault[tag] = env.take_media_fault(ns_index, first, count_minus_one, kind);
    packets_sent[tag] = 0;
    blocks_left[tag].delete();
    if (kind == MediaRead) begin
      for (int b = 0; b <= count_minus_one; b++) blocks_left[tag].push_back(b);
      if (env.media_random_order) blocks_left[tag].shuffle();
      // Draw any extra ready time per request, never from the other requests
      ready_at[tag] = env.cycle + env.media_read_latency + env.media_ns_latency[ns_index] +
          ((read_jitter > 0) ? $urandom_range(0, read_jitter) : 0);
      read_tags.push_back(tag);
    end else if (kind == MediaWrite) begin
      write_order.push_back(tag);
    end else begin
      // Change the blocks at once, because the namespace barrier keeps every other piece away
      if (fault[tag] == MediaOk && kind != MediaFlush)
        cvs.space_request(kind, ns_index, first, count_minus_one, deac);
      respond(tag, fault[tag], env.cycle + env.media_write_latency + env.media_ns_latency[ns_index]);
    end
    if (kind == MediaRead || kind == MediaWrite)
      window_bytes += longint'(count_minus_one + 1) * block_bytes_of(ns_index);
  endfunction

  // A barrier request of a namespace is alone at the media: no read, write or other barrier
  // request of that namespace is outstanding beside it. The exception is the deallocate requests
  // of one Dataset Management command, of which up to MediaDeallocateLimit may be outstanding.
  function automatic void check_barrier(int tag, int kind, int ns_index);
    bit barrier = kind inside {MediaWriteZeroes, MediaWriteUncorr, MediaDeallocate};
    int deallocates = 0;
    foreach (busy[t]) begin
      if (!busy[t] || ns[t] != ns_index || op[t] == MediaFlush || kind == MediaFlush) continue;
      if (kind == MediaDeallocate && op[t] == MediaDeallocate) begin
        deallocates++;
        continue;
      end
      if (barrier || op[t] inside {MediaWriteZeroes, MediaWriteUncorr, MediaDeallocate})
        env.fail($sformatf("media request tag %0d (operation %0d) on namespace %0d while tag %0d (operation %0d) is outstanding there",
                           tag, kind, ns_index + 1, t, op[t]));
    end
    if (deallocates >= MediaDeallocateLimit)
      env.fail($sformatf("media deallocate tag %0d on namespace %0d beside %0d outstanding ones",
                         tag, ns_index + 1, deallocates));
    if (deallocates + 1 > most_deallocates) most_deallocates = deallocates + 1;
  endfunction

  function automatic void respond(int tag, int status, longint unsigned when);
    response_tag.push_back(tag);
    response_status.push_back(status);
    response_at.push_back(when);
  endfunction

  // Take one write stream beat
  function automatic void write_data(logic [511:0] data, logic [63:0] meta, int tid, logic last,
                                     logic abort);
    int tag;
    int block_beats;
    int total_beats;
    int block;
    int beat;
    if (write_order.size() == 0) begin
      env.fail($sformatf("media write data with TID %0d and no write request waiting", tid));
      return;
    end
    tag = write_order[0];
    block_beats = block_bytes_of(ns[tag]) / 64;
    total_beats = (nlb[tag] + 1) * block_beats;
    block = write_beat / block_beats;
    beat = write_beat % block_beats;
    if (tid != tag)
      env.fail($sformatf("media write data TID %0d, expected %0d (requests in order)", tid, tag));
    if (beat == 0) begin
      bytes_t image = new[block_bytes_of(ns[tag]) + md_bytes_of(ns[tag])];
      write_images.push_back(image);
    end
    for (int i = 0; i < 64; i++) write_images[block][64*beat+i] = data[8*i+:8];
    if (meta_slot(ns[tag], beat) >= 0) begin
      for (int i = 0; i < 8; i++)
      write_images[block][block_bytes_of(ns[tag])+8*meta_slot(ns[tag], beat)+i] = meta[8*i+:8];
    end else if (meta != 0 && !abort)
      env.fail($sformatf("media write tag %0d block %0d beat %0d: metadata lane %0h, expected 0", tag,
                         block, beat, meta));
    write_beat++;
    write_beats++;
    if (last != (write_beat == total_beats))
      env.fail($sformatf("media write tag %0d: TLAST %0d on beat %0d of %0d", tag, last, write_beat,
                         total_beats));
    if (abort && !last) env.fail($sformatf("media write tag %0d: abort on a beat that is not last", tag));
    if (last || write_beat == total_beats) begin
      int status = fault[tag];
      if (abort) status = MediaAborted;
      else if (status == MediaOk) begin
        foreach (write_images[b]) begin
          env.media_blocks[env.block_key(ns[tag], slba[tag] + b)] = write_images[b];
          env.record_block_write(ns[tag], slba[tag] + b, write_images[b]);
          if (env.media_uncorr.exists(env.block_key(ns[tag], slba[tag] + b)))
            env.media_uncorr.delete(env.block_key(ns[tag], slba[tag] + b));
        end
      end
      respond(tag, status, env.cycle + env.media_write_latency + env.media_ns_latency[ns[tag]] +
                           ((write_jitter > 0) ? $urandom_range(0, write_jitter) : 0));
      write_images.delete();
      write_order.pop_front();
      write_beat = 0;
    end
  endfunction

  // Open the next read packet
  function automatic void open_packet();
    int ready_tags[$];
    int pick;
    addr_t key;
    foreach (read_tags[i])
    if (ready_at[read_tags[i]] <= env.cycle && blocks_left[read_tags[i]].size() > 0)
      ready_tags.push_back(i);
    if (ready_tags.size() == 0) return;
    pick = ready_tags[(env.media_random_order && !oldest_first) ? $urandom_range(0, ready_tags.size() - 1) : 0];
    packet_tag = read_tags[pick];
    packet_block = blocks_left[packet_tag].pop_front();
    packet_beat = 0;
    key = env.block_key(ns[packet_tag], slba[packet_tag] + packet_block);
    packet_dealloc = env.block_deallocated(ns[packet_tag], slba[packet_tag] + packet_block);
    packet_uncorr = env.media_uncorr.exists(key);
    packet_image = env.media_block(ns[packet_tag], slba[packet_tag] + packet_block);
    if (packet_uncorr) foreach (packet_image[i]) packet_image[i] = byte_t'($urandom);
    packet_open = 1;
  endfunction

  // Forget what the instance will never see again, as a backend may when a drain starts
  // Writes whose data is cut off or never started are dropped whole, and reads are dropped or
  // kept running at random. The beat or response on offer stays until the instance takes it.
  function automatic void start_drain();
    drain_keep_reads = env.media_drain_keep_reads;
    drain_ack_at = env.cycle + env.media_drain_delay;
    drains++;
    if (write_beat > 0) env.note($sformatf("media drain drops write tag %0d cut off after %0d beats",
                                           write_order[0], write_beat));
    foreach (write_order[i]) begin
      busy[write_order[i]] = 0;
      outstanding_count--;
      drain_dropped++;
    end
    write_order.delete();
    write_images.delete();
    write_beat = 0;
    if (!drain_keep_reads) begin
      for (int i = read_tags.size() - 1; i >= 0; i--) begin
        int tag = read_tags[i];
        if (rd_tvalid && packet_open && packet_tag == tag) continue;
        blocks_left[tag].delete();
        busy[tag] = 0;
        outstanding_count--;
        drain_dropped++;
        read_tags.delete(i);
      end
      if (packet_open) begin
        packet_cut = 1;
        blocks_left[packet_tag].delete();
      end
    end
  endfunction

  // Nothing of the instance's old requests is left
  function automatic bit drain_done();
    return !rd_tvalid && !packet_open && !rsp_valid && response_tag.size() == 0 && write_order.size() == 0 &&
        read_tags.size() == 0 && env.cycle >= drain_ack_at;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready <= 0;
      rsp_valid <= 0;
      rsp_tag <= 0;
      rsp_status <= 0;
      wr_tready <= 0;
      rd_tvalid <= 0;
      rd_tdata <= 0;
      rd_tmeta <= 0;
      rd_tid <= 0;
      rd_tlast <= 0;
      rd_tuser_blk <= 0;
      rd_tuser_dealloc <= 0;
      rd_tuser_uncorr <= 0;
      foreach (busy[t]) begin
        busy[t] = 0;
        blocks_left[t].delete();
      end
      write_order.delete();
      write_images.delete();
      write_beat = 0;
      response_tag.delete();
      response_status.delete();
      response_at.delete();
      read_tags.delete();
      packet_open = 0;
      outstanding_count = 0;
      window_bytes = 0;
      window_start = env.cycle;
      drain_ack <= 0;
      drain_seen = 0;
      draining = 1;
      packet_cut = 0;
      ack_release_at = 0;
    end else begin
      // Answer the drain handshake
      if (drain_port) begin
        if (drain_req && !drain_seen) begin
          if (drain_ack) env.fail("med_drain_req raised while med_drain_ack was still high");
          drain_seen = 1;
          start_drain();
        end
        if (!drain_req && drain_seen && !drain_ack) drain_seen = 0;
        if (drain_seen && !drain_ack && drain_done()) drain_ack <= 1;
        if (drain_req && drain_ack && ack_release_at != 0)
          env.fail("med_drain_req raised again while med_drain_ack was still high");
        if (!drain_req && drain_ack) begin
          if (ack_release_at == 0) ack_release_at = env.cycle + drain_ack_hold;
          if (env.cycle >= ack_release_at) begin
            drain_ack <= 0;
            drain_seen = 0;
            draining = 0;
            ack_release_at = 0;
            env.note($sformatf("media drain %0d ended, %0d old requests dropped so far", drains, drain_dropped));
          end
        end
      end else draining = 0;

      // Accept requests
      if (req_valid && req_ready)
        accept(req_tag, req_op, req_ns, req_slba, req_nlb, req_fua, req_lr, req_deac);

      // Accept write data
      if (wr_tvalid && wr_tready) write_data(wr_tdata, wr_tmeta, wr_tid, wr_tlast, wr_tuser_abort);

      // Send read data, one packet at a time
      if (rd_tvalid && rd_tready) begin
        read_beats++;
        packet_beat++;
        if (packet_cut) begin
          packet_open = 0;
          packet_cut = 0;
          busy[packet_tag] = 0;
          outstanding_count--;
          drain_dropped++;
          foreach (read_tags[i]) if (read_tags[i] == packet_tag) begin
            read_tags.delete(i);
            break;
          end
        end else if (rd_tlast) begin
          packet_open = 0;
          packets_sent[packet_tag]++;
          if (packets_sent[packet_tag] == nlb[packet_tag] + 1) begin
            automatic int status = fault[packet_tag];
            foreach (read_tags[i]) if (read_tags[i] == packet_tag) begin
              read_tags.delete(i);
              break;
            end
            respond(packet_tag, status, env.cycle);
          end
        end
      end
      if (!rd_tvalid || rd_tready) begin
        rd_tvalid <= 0;
        if (!packet_open && chance(env.media_ready_percent)) open_packet();
        if (packet_open && chance(env.media_ready_percent)) begin
          automatic int beats = block_bytes_of(ns[packet_tag]) / 64;
          automatic int slot = meta_slot(ns[packet_tag], packet_beat);
          automatic logic [511:0] data;
          automatic logic [63:0] meta = 0;
          for (int i = 0; i < 64; i++) data[8*i+:8] = packet_image[64*packet_beat+i];
          if (slot >= 0)
            for (int i = 0; i < 8; i++)
            meta[8*i+:8] = packet_image[block_bytes_of(ns[packet_tag])+8*slot+i];
          rd_tvalid <= 1;
          rd_tdata <= data;
          rd_tmeta <= meta;
          rd_tid <= packet_tag;
          rd_tlast <= packet_beat == beats - 1;
          rd_tuser_blk <= packet_block;
          rd_tuser_dealloc <= packet_dealloc;
          rd_tuser_uncorr <= packet_uncorr;
        end
      end

      // Return responses
      if (rsp_valid && rsp_ready) begin
        busy[rsp_tag] = 0;
        outstanding_count--;
      end
      if (!rsp_valid || rsp_ready) begin
        rsp_valid <= 0;
        foreach (response_tag[i]) begin
          if (response_at[i] <= env.cycle) begin
            rsp_valid <= 1;
            rsp_tag <= response_tag[i];
            rsp_status <= response_status[i];
            response_tag.delete(i);
            response_status.delete(i);
            response_at.delete(i);
            break;
          end
        end
      end

      // Limit bytes per 1,000 cycles in shortage mode
      if (env.cycle >= window_start + 1000) begin
        window_start = env.cycle;
        if (shortage_carry && env.media_shortage_bytes != 0 && window_bytes > env.media_shortage_bytes)
          window_bytes -= env.media_shortage_bytes;
        else window_bytes = 0;
      end
      if (request_stall_max > 0 && env.cycle >= request_stall_until + 8 && $urandom_range(0, 19) == 0)
        request_stall_until = env.cycle + $urandom_range(5, request_stall_max);
      req_ready <= chance(env.media_ready_percent) &&
          (env.media_shortage_bytes == 0 || window_bytes < env.media_shortage_bytes) &&
          env.cycle >= request_stall_until;
      wr_tready <= chance(env.media_ready_percent);
    end
  end

  // Restart the drain window at each instance reset
  always @(posedge clk or negedge instance_rst_n) begin
    if (!instance_rst_n) begin
      draining = 1;
      since_release = 0;
    end else if (since_release < 16) since_release++;
  end

  // Offers held across an instance reset must not change
  assert property (@(posedge clk) disable iff (!rst_n) rd_tvalid && !rd_tready |=> rd_tvalid && $stable(
      {rd_tdata, rd_tmeta, rd_tid, rd_tlast, rd_tuser_blk}
  ))
  else env.fail("media model withdrew or changed a read beat on offer");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      {rsp_tag, rsp_status}
  ))
  else env.fail("media model withdrew or changed a response on offer");

`ifndef SYNTHESIS
  // Request and stream rules
  assert property (@(posedge clk) disable iff (!rst_n || !instance_rst_n) req_valid && !req_ready |=> req_valid && $stable(
      {req_tag, req_op, req_ns, req_slba, req_nlb}
  ))
  else env.fail("media request changed before it was accepted");
  assert property (@(posedge clk) disable iff (!rst_n || !instance_rst_n) wr_tvalid && !wr_tready |=> wr_tvalid && $stable(
      {wr_tdata, wr_tmeta, wr_tid, wr_tlast}
  ))
  else env.fail("media write beat changed before it was accepted");
  assert property (@(posedge clk) reset_checks && !instance_rst_n |-> !req_valid && !wr_tvalid && !rsp_ready && !rd_tready &&
                   !(drain_port && drain_req))
  else
    env.fail($sformatf("media port in reset: req_valid %b wr_tvalid %b rsp_ready %b rd_tready %b drain_req %b",
                       req_valid, wr_tvalid, rsp_ready, rd_tready, drain_req));

  // Drain rules: nothing new is sent and everything old is taken until the drain ends
  // The port opens in the cycle the request falls, while the acknowledge is still high.
  wire drain_window = drain_port && draining && !(drain_ack && !drain_req);
  assert property (@(posedge clk) disable iff (!rst_n || !instance_rst_n) drain_window |-> !req_valid && !wr_tvalid)
  else env.fail($sformatf("media request or write beat sent before the drain ended (req_valid %b wr_tvalid %b)",
                          req_valid, wr_tvalid));
  assert property (@(posedge clk) disable iff (!rst_n || !instance_rst_n)
                   drain_window && since_release >= 3 |-> rd_tready && rsp_ready)
  else env.fail($sformatf("media read ready %b or response ready %b low during the drain", rd_tready, rsp_ready));
  assert property (@(posedge clk) disable iff (!rst_n || !instance_rst_n) drain_ack && !drain_req |=> !drain_req)
  else env.fail("med_drain_req raised again before med_drain_ack fell");
  assert property (@(posedge clk) disable iff (!rst_n || !instance_rst_n) drain_req && !drain_ack |=> drain_req)
  else env.fail("med_drain_req fell before med_drain_ack was given");
`endif

endmodule
