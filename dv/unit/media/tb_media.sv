// Media port unit testbench

module tb_media;
  import fxn_pkg::*;

  localparam fxn_cfg_t CFG = FXN_CFG_FULL;
  localparam int NUM_NS = CFG.num_ns;
  localparam int NUM_TAG = CFG.num_tag;
  localparam int NUM_TENANT = CFG.num_tenant;
  localparam int BENCH_TENANTS = 4;

  typedef struct {
    bit busy;
    piece_op_e op;
    int ns;
    int blocks;
    bit requested;
    int beats_sent;
    int beats_seen;
    int beats_total;
    int packets_left;
    int fail_blk;
    bit fail_uncorr;
    logic [7:0] fail_sc;
    pi_ctl_t ctl;
    media_status_e status;
    bit responded;
  } tag_model_t;

  typedef struct {
    int tag;
    int blk;
    int beats;
    bit dealloc;
    bit uncorr;
    logic [7:0] pi_sc;
    int generation;
  } packet_t;

  logic clk;
  logic rst_n;
  logic backend_rst_n;
  logic med_drain_req;
  logic med_drain_ack;
  logic drain_busy;
  ns_cfg_t ns_cfg[NUM_NS];
  tenant_cfg_t tenant_cfg[NUM_TENANT];
  logic med_cmd_valid;
  logic med_cmd_ready;
  med_cmd_t med_cmd;
  logic evt_valid;
  logic evt_ready;
  piece_evt_t evt;
  logic wr_go_valid;
  logic wr_go_ready;
  tag_t wr_go_tag;
  logic mbeat_valid;
  logic mbeat_ready;
  med_beat_t mbeat;
  logic med_req_valid;
  logic med_req_ready;
  tag_t med_req_tag;
  media_op_e med_req_op;
  ns_t med_req_ns;
  lba_t med_req_slba;
  logic [NLB_W-1:0] med_req_nlb;
  logic med_req_fua;
  logic med_req_lr;
  logic med_req_deac;
  logic med_rsp_valid;
  logic med_rsp_ready;
  tag_t med_rsp_tag;
  media_status_e med_rsp_status;
  logic med_rd_tvalid;
  logic med_rd_tready;
  logic [HDATA_W-1:0] med_rd_tdata;
  logic [META_W-1:0] med_rd_tmeta;
  tag_t med_rd_tid;
  logic med_rd_tlast;
  logic [NLB_W-1:0] med_rd_tuser_blk;
  logic med_rd_tuser_dealloc;
  logic med_rd_tuser_uncorr;

  logic cmp_evt_valid;
  piece_evt_t cmp_evt;
  logic pi_set_valid;
  tag_t pi_set_tag;
  pi_ctl_t pi_set_ctl;

  fxn_media #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ns_cfg(ns_cfg),
      .tenant_cfg(tenant_cfg),
      .med_cmd_valid(med_cmd_valid),
      .med_cmd_ready(med_cmd_ready),
      .med_cmd(med_cmd),
      .evt_valid(evt_valid),
      .evt_ready(evt_ready),
      .evt(evt),
      .wr_go_valid(wr_go_valid),
      .wr_go_ready(wr_go_ready),
      .wr_go_tag(wr_go_tag),
      .mbeat_valid(mbeat_valid),
      .mbeat_ready(mbeat_ready),
      .mbeat(mbeat),
      .med_req_valid(med_req_valid),
      .med_req_ready(med_req_ready),
      .med_req_tag(med_req_tag),
      .med_req_op(med_req_op),
      .med_req_ns(med_req_ns),
      .med_req_slba(med_req_slba),
      .med_req_nlb(med_req_nlb),
      .med_req_fua(med_req_fua),
      .med_req_lr(med_req_lr),
      .med_req_deac(med_req_deac),
      .med_rsp_valid(med_rsp_valid),
      .med_rsp_ready(med_rsp_ready),
      .med_rsp_tag(med_rsp_tag),
      .med_rsp_status(med_rsp_status),
      .med_rd_tvalid(med_rd_tvalid),
      .med_rd_tready(med_rd_tready),
      .med_rd_tdata(med_rd_tdata),
      .med_rd_tmeta(med_rd_tmeta),
      .med_rd_tid(med_rd_tid),
      .med_rd_tlast(med_rd_tlast),
      .med_rd_tuser_blk(med_rd_tuser_blk),
      .med_rd_tuser_dealloc(med_rd_tuser_dealloc),
      .med_rd_tuser_uncorr(med_rd_tuser_uncorr),
      .pi_set_valid(pi_set_valid),
      .pi_set_tag(pi_set_tag),
      .pi_set_ctl(pi_set_ctl),
      .pi_set_check_ctl('0),
      .cmp_evt_valid(cmp_evt_valid),
      .cmp_evt_ready(1'b1),
      .cmp_evt(cmp_evt),
      .med_drain_req(med_drain_req),
      .med_drain_ack(med_drain_ack),
      .drain_busy(drain_busy)
  );

  // Give each request protection settings, none for these namespaces
  always @(posedge clk) begin
    pi_set_valid <= med_cmd_valid && med_cmd_ready;
    pi_set_tag   <= med_cmd.tag;
    pi_set_ctl   <= tags[int'(med_cmd.tag)].ctl;
  end

  tag_model_t tags[NUM_TAG];
  byte unsigned images[int][$];
  med_cmd_t cmd_queue[$];
  med_cmd_t sent[NUM_TAG];
  int write_order[$];
  med_beat_t beat_expect[$];
  packet_t packets[$];
  int responses[$];
  int response_generation[$];
  int free_tags[$];
  packet_t current;
  int beat_index;
  bit in_packet;
  localparam longint WATCHDOG_CYCLES = 1_000_000;

  longint cycle;
  int errors;
  int stall_pct;
  int done_count;
  int generation;
  bit draining;
  bit rsp_old;
  bit cut_packets;
  int drains;
  int ack_delay;
  int ack_linger;
  bit hold_ack;
  bit drain_req_before;
  int drained_beats;
  int drained_responses;
  int beats_checked;
  int filled_beats;
  int error_blocks;

  // Media issue model: outstanding 512-byte units and command order per tenant
  int owed_units[NUM_TENANT];
  int tenant_order[NUM_TENANT][$];
  longint accept_cycle[NUM_TAG];
  int watch_tenant;
  longint watch_worst;
  int watch_count;
  int cap_holds;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("TEST FAILED (no end after %0d cycles)", cycle);
      $fatal(1, "tb_media: cycle watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  function automatic logic [HDATA_W-1:0] beat_data(input int tag, input int blk, input int beat);
    logic [HDATA_W-1:0] data;
    for (int w = 0; w < HDATA_W / 32; w++)
    data[w*32+:32] = {tag[11:0], blk[11:0], beat[3:0], w[3:0]};
    return data;
  endfunction

  function automatic status_t expected_status(input int tag);
    if (tags[tag].fail_blk >= 0) begin
      return make_status(SCT_MEDIA, tags[tag].fail_sc, 1'b0);
    end
    case (tags[tag].status)
      MST_OK: return STATUS_SUCCESS;
      MST_WRITE_FAULT: return make_status(SCT_MEDIA, SC_WRITE_FAULT, 1'b0);
      MST_UNRECOVERED_READ: return make_status(SCT_MEDIA, SC_UNRECOVERED_READ, 1'b0);
      default: return make_status(SCT_GENERIC, SC_INTERNAL_ERROR, 1'b0);
    endcase
  endfunction

  // Units of a command as the specification counts them against MEDIA_CAP
  function automatic int command_units(input med_cmd_t command);
    if (command.op == POP_FLUSH) return 0;
    return (int'(command.nlb) + 1) * (ns_cfg[int'(command.ns)].lba_4k ? 8 : 1);
  endfunction

  // Tracker side: commands with free tags
  always @(posedge clk) begin
    if (!rst_n) begin
      med_cmd_valid <= 1'b0;
    end else begin
      if (med_cmd_valid && med_cmd_ready) begin
        med_cmd_valid <= 1'b0;
        accept_cycle[int'(med_cmd.tag)] = cycle;
      end
      if ((!med_cmd_valid || med_cmd_ready) && cmd_queue.size() != 0 && $urandom_range(
              0, 99
          ) >= stall_pct) begin
        med_cmd_valid <= 1'b1;
        med_cmd <= cmd_queue.pop_front();
      end
    end
  end

  // Backend: take requests and plan packets and responses
  always @(posedge clk) begin
    med_req_ready <= ($urandom_range(0, 99) >= stall_pct);
    if (rst_n && med_req_valid && med_req_ready) begin
      int tag;
      media_op_e want;
      if (draining) fail("request during the drain");
      tag = int'(med_req_tag);
      case (sent[tag].op)
        POP_WRITE: want = MOP_WRITE;
        POP_FLUSH: want = MOP_FLUSH;
        default:   want = MOP_READ;
      endcase
      if (!tags[tag].busy || tags[tag].requested)
        fail($sformatf("request tag %0d unexpected", tag));
      begin
        int tenant;
        int units;
        int cap_units;
        tenant = int'(sent[tag].tenant);
        units = command_units(sent[tag]);
        cap_units = int'(tenant_cfg[tenant].media_cap) / 512;
        if (tenant_order[tenant].size() == 0 || tenant_order[tenant][0] != tag)
          fail($sformatf("request tag %0d of tenant %0d out of its tenant's order", tag, tenant));
        else void'(tenant_order[tenant].pop_front());
        if (owed_units[tenant] != 0 && owed_units[tenant] + units > cap_units)
          fail($sformatf("request tag %0d of tenant %0d: %0d units outstanding plus %0d past MEDIA_CAP %0d units",
                         tag, tenant, owed_units[tenant], units, cap_units));
        if (owed_units[tenant] != 0 && owed_units[tenant] + units > cap_units / 2) cap_holds++;
        owed_units[tenant] += units;
        if (tenant == watch_tenant) begin
          watch_count++;
          if (cycle - accept_cycle[tag] > watch_worst) watch_worst = cycle - accept_cycle[tag];
        end
      end
      if (med_req_op != want || med_req_ns != sent[tag].ns || med_req_slba != sent[tag].slba
          || med_req_nlb != sent[tag].nlb || med_req_fua != sent[tag].fua
          || med_req_lr != sent[tag].lr || med_req_deac != sent[tag].deac) begin
        fail($sformatf("request tag %0d fields wrong", tag));
      end
      tags[tag].requested = 1'b1;
      if (sent[tag].op == POP_WRITE) write_order.push_back(tag);
      if (sent[tag].op == POP_READ) begin
        automatic int order[$];
        for (int b = 0; b < tags[tag].blocks; b++) order.push_back(b);
        order.shuffle();
        tags[tag].packets_left = tags[tag].blocks;
        foreach (order[i]) begin
          packet_t item;
          item.tag = tag;
          item.blk = order[i];
          item.beats = ns_cfg[tags[tag].ns].lba_4k ? 64 : 8;
          item.dealloc = ($urandom_range(0, 9) == 0);
          item.uncorr = ($urandom_range(0, 19) == 0);
          item.pi_sc = 0;
          item.generation = generation;
          if (tags[tag].ctl.mode == PI_CHECK) item.pi_sc = build_pi_block(tag, order[i], item);
          tags[tag].beats_total += item.beats;
          packets.insert($urandom_range(0, packets.size()), item);
        end
      end else begin
        responses.push_back(tag);
        response_generation.push_back(generation);
      end
    end
  end

  // Backend read stream, packets interleaved at packet boundaries
  always @(posedge clk) begin
    if (!backend_rst_n) begin
      med_rd_tvalid <= 1'b0;
      in_packet = 1'b0;
    end else begin
      if (med_rd_tvalid && med_rd_tready && current.generation != generation) begin
        // Old beats are taken and dropped; the backend may also cut the packet short
        drained_beats++;
        if (!rst_n) fail("read beat taken in reset");
        med_rd_tvalid <= 1'b0;
        beat_index++;
        if (beat_index == current.beats || (cut_packets && $urandom_range(0, 3) == 0)) begin
          in_packet = 1'b0;
          images.delete(image_key(current.tag, current.blk));
        end
      end else if (med_rd_tvalid && med_rd_tready) begin
        med_beat_t item;
        bit fill;
        bit dulbe;
        dulbe = ns_cfg[tags[current.tag].ns].dulbe;
        fill = current.dealloc && !dulbe && !current.uncorr;
        item.data = fill ? {(HDATA_W / 32) {ns_cfg[tags[current.tag].ns].read_pattern}}
            : med_rd_tdata;
        item.meta = fill ? '0 : med_rd_tmeta;
        item.tag = tag_t'(current.tag);
        item.blk_idx = NLB_W'(current.blk);
        item.err = current.uncorr || (current.dealloc && dulbe) ||
            (current.pi_sc != 0 && med_rd_tlast);
        item.last = med_rd_tlast;
        if (fill) filled_beats++;
        beat_expect.push_back(item);
        tags[current.tag].beats_sent++;
        if (item.err && (tags[current.tag].fail_blk < 0 || current.blk < tags[current.tag].fail_blk)) begin
          tags[current.tag].fail_blk = current.blk;
          tags[current.tag].fail_uncorr = current.uncorr;
          tags[current.tag].fail_sc = current.uncorr ? SC_UNRECOVERED_READ :
              (current.dealloc && dulbe) ? SC_DEALLOCATED : current.pi_sc;
        end
        med_rd_tvalid <= 1'b0;
        beat_index++;
        if (beat_index == current.beats) begin
          in_packet = 1'b0;
          images.delete(image_key(current.tag, current.blk));
          tags[current.tag].packets_left--;
          if (tags[current.tag].packets_left == 0) begin
            responses.push_back(current.tag);
            response_generation.push_back(generation);
          end
        end
      end
      if (!in_packet && packets.size() != 0 && $urandom_range(0, 99) >= stall_pct &&
          (!draining || packets[0].generation != generation)) begin
        current = packets.pop_front();
        in_packet = 1'b1;
        beat_index = 0;
      end
      if (in_packet && (!med_rd_tvalid || med_rd_tready)) begin
        med_rd_tvalid <= 1'b1;
        if (images.exists(image_key(current.tag, current.blk))) begin
          med_rd_tdata <= image_data(current.tag, current.blk, beat_index);
          med_rd_tmeta <= image_meta(current.tag, current.blk, beat_index);
        end else begin
          med_rd_tdata <= beat_data(current.tag, current.blk, beat_index);
          med_rd_tmeta <= {current.tag[15:0], current.blk[15:0], beat_index[15:0], 16'h5a5a};
        end
        med_rd_tid <= tag_t'(current.tag);
        med_rd_tlast <= (beat_index == current.beats - 1);
        med_rd_tuser_blk <= NLB_W'(current.blk);
        med_rd_tuser_dealloc <= current.dealloc;
        med_rd_tuser_uncorr <= current.uncorr;
      end
    end
  end

  // Backend responses after the last packet
  always @(posedge clk) begin
    if (!backend_rst_n) begin
      med_rsp_valid <= 1'b0;
    end else begin
      if (med_rsp_valid && med_rsp_ready) begin
        med_rsp_valid <= 1'b0;
        if (rsp_old) drained_responses++;
        if (!rst_n) fail("response taken in reset");
        if (!rsp_old && rst_n) begin
          owed_units[int'(sent[int'(med_rsp_tag)].tenant)] -= command_units(sent[int'(med_rsp_tag)]);
        end
      end
      if ((!med_rsp_valid || med_rsp_ready) && responses.size() != 0 && $urandom_range(
              0, 99
          ) >= stall_pct) begin
        int tag;
        tag = responses.pop_front();
        rsp_old = (response_generation.pop_front() != generation);
        if (!rsp_old) tags[tag].responded = 1'b1;
        med_rsp_valid <= 1'b1;
        med_rsp_tag <= tag_t'(tag);
        med_rsp_status <= rsp_old ? MST_OK : tags[tag].status;
      end
    end
  end

  // Backend drain: drop old packets or send them, send old responses, and acknowledge when none
  // is left
  function automatic bit backend_holds_old();
    foreach (packets[i]) if (packets[i].generation != generation) return 1'b1;
    foreach (response_generation[i]) if (response_generation[i] != generation) return 1'b1;
    return (in_packet && current.generation != generation) || med_rd_tvalid || med_rsp_valid;
  endfunction

  always @(posedge clk) begin
    if (!backend_rst_n) begin
      med_drain_ack <= 1'b0;
      draining = 1'b0;
      ack_linger = 0;
    end else begin
      if (med_drain_ack && !med_drain_req) begin
        if (ack_linger == 0) begin
          med_drain_ack <= 1'b0;
          draining = 1'b0;
        end else begin
          ack_linger--;
        end
      end else if (med_drain_req && !draining && !med_drain_ack) begin
        packet_t kept[$];
        draining = 1'b1;
        drains++;
        ack_delay = $urandom_range(0, 40);
        if ($urandom_range(0, 1) == 0) begin
          foreach (packets[i]) begin
            if (packets[i].generation == generation) kept.push_back(packets[i]);
            else images.delete(image_key(packets[i].tag, packets[i].blk));
          end
          packets = kept;
        end
      end else if (med_drain_req && draining && !med_drain_ack) begin
        if (ack_delay != 0) ack_delay--;
        else if (!hold_ack && !backend_holds_old()) med_drain_ack <= 1'b1;
      end
    end
  end

  // Port rules in reset and during the drain
  always @(posedge clk) begin
    if (!rst_n && (med_rd_tready === 1'b1 || med_rsp_ready === 1'b1 || med_req_valid === 1'b1 ||
                   med_drain_req === 1'b1 || mbeat_valid === 1'b1 || evt_valid === 1'b1 ||
                   wr_go_valid === 1'b1 || med_cmd_ready === 1'b1)) begin
      fail("port ready or valid high in reset");
    end
    if (rst_n && drain_busy && (mbeat_valid || evt_valid || wr_go_valid || med_req_valid ||
                                cmp_evt_valid || med_cmd_ready)) begin
      fail("unit passed something on before the drain ended");
    end
    if (rst_n && med_drain_req && !(med_rd_tready && med_rsp_ready)) begin
      fail("read stream or response port not ready during the drain");
    end
    if (rst_n && med_drain_req && !drain_busy) fail("drain request with the port open");
    if (rst_n && med_drain_req && !drain_req_before && med_drain_ack) begin
      fail("drain requested under an old acknowledge");
    end
    drain_req_before <= rst_n && med_drain_req;
  end

  // Data mover side: beats, wr_go and events
  always @(posedge clk) begin
    mbeat_ready <= ($urandom_range(0, 99) >= stall_pct);
    wr_go_ready <= ($urandom_range(0, 99) >= stall_pct);
    evt_ready   <= ($urandom_range(0, 99) >= stall_pct);
    if (rst_n && mbeat_valid && mbeat_ready) begin
      med_beat_t want;
      want = beat_expect.pop_front();
      if (mbeat !== want)
        fail($sformatf("beat of tag %0d block %0d differs", want.tag, want.blk_idx));
      if (want.err) error_blocks++;
      tags[int'(mbeat.tag)].beats_seen++;
      beats_checked++;
    end
    if (rst_n && wr_go_valid && wr_go_ready) begin
      if (write_order.size() == 0 || int'(wr_go_tag) != write_order[0]) begin
        fail($sformatf("wr_go tag %0d out of request order", wr_go_tag));
      end else begin
        void'(write_order.pop_front());
      end
    end
    if (rst_n && evt_valid && evt_ready) begin
      int tag;
      tag = int'(evt.tag);
      if (!tags[tag].busy || !tags[tag].responded)
        fail($sformatf("event for tag %0d unexpected", tag));
      if (evt.kind != PEV_MEDIA_DONE) fail("event kind wrong");
      if (tags[tag].beats_seen != tags[tag].beats_total) begin
        fail($sformatf(
             "tag %0d done after %0d of %0d beats", tag, tags[tag].beats_seen, tags[tag].beats_total
             ));
      end
      if (evt.status != expected_status(tag)) begin
        fail($sformatf("tag %0d status %h, expected %h", tag, evt.status, expected_status(tag)));
      end
      // Name the lowest failing block, or block 0 without a flagged block
      if (int'(evt.blk) != ((tags[tag].fail_blk >= 0) ? tags[tag].fail_blk : 0)) begin
        fail($sformatf("tag %0d failing block %0d, expected %0d", tag, evt.blk, tags[tag].fail_blk
             ));
      end
      tags[tag].busy = 1'b0;
      free_tags.push_back(tag);
      done_count++;
    end
  end

  // Protection information model, written from the field definitions with bitwise CRCs
  localparam logic [15:0] T10_POLY = 16'h8BB7;
  localparam logic [31:0] CRC32C_POLY_REFLECTED = 32'h82F6_3B78;

  int pi_blocks;
  int pi_errors_planned[string];

  function automatic logic [15:0] crc16_t10(input byte unsigned bytes[$]);
    logic [15:0] crc = 16'h0000;
    foreach (bytes[i]) begin
      crc ^= {bytes[i], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ T10_POLY) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc32c(input byte unsigned bytes[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc ^= {24'h0, bytes[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ CRC32C_POLY_REFLECTED) : (crc >> 1);
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  function automatic int image_key(input int tag, input int blk);
    return tag * 65536 + blk;
  endfunction

  function automatic logic [HDATA_W-1:0] image_data(input int tag, input int blk, input int beat);
    logic [HDATA_W-1:0] data;
    for (int i = 0; i < 64; i++) data[8*i+:8] = images[image_key(tag, blk)][64*beat+i];
    return data;
  endfunction

  // Metadata rides the last M/8 beats of the block
  function automatic logic [META_W-1:0] image_meta(input int tag, input int blk, input int beat);
    logic [META_W-1:0] meta = '0;
    int data_bytes = ns_cfg[tags[tag].ns].lba_4k ? 4096 : 512;
    int md = ns_cfg[tags[tag].ns].md_bytes;
    int beats = data_bytes / 64;
    if (beat >= beats - md / 8)
      for (int i = 0; i < 8; i++)
      meta[8*i+:8] = images[image_key(tag, blk)][data_bytes+8*(beat-(beats-md/8))+i];
    return meta;
  endfunction

  // Settings of a read in a PI namespace, with bases near the carry out of bit 39
  function automatic pi_ctl_t plan_pi_ctl(input int ns, input lba_t slba);
    pi_ctl_t ctl = '0;
    if (ns_cfg[ns].pi_type == 0) return ctl;
    ctl.pi_type = ns_cfg[ns].pi_type;
    ctl.guard32 = ns_cfg[ns].guard32;
    ctl.lba_4k = ns_cfg[ns].lba_4k;
    ctl.md_bytes = ns_cfg[ns].md_bytes;
    ctl.mode = ($urandom_range(0, 7) == 0) ? PI_PASS : PI_CHECK;
    ctl.chk_guard = ($urandom_range(0, 5) != 0);
    ctl.chk_app = ($urandom_range(0, 5) != 0);
    ctl.chk_ref = ($urandom_range(0, 5) != 0);
    ctl.app_tag = 16'($urandom);
    ctl.app_mask = ($urandom_range(0, 3) == 0) ? 16'hFFFF : 16'($urandom);
    if (ctl.pi_type == 1) ctl.ref_tag = PI_REF_W'(slba);
    else ctl.ref_tag = {16'($urandom), $urandom, $urandom};
    if ($urandom_range(0, 2) == 0) ctl.ref_tag[39:3] = '1;
    return ctl;
  endfunction

  // Build one block with its PI, spoil some field on chosen blocks, and return the status the
  // port must report for it (0 for none)
  function automatic logic [7:0] build_pi_block(input int tag, input int blk, input packet_t item);
    pi_ctl_t ctl = tags[tag].ctl;
    int data_bytes = ctl.lba_4k ? 4096 : 512;
    int md = ctl.md_bytes;
    int pi_bytes = ctl.guard32 ? 16 : 8;
    byte unsigned block[$];
    byte unsigned covered[$];
    logic [31:0] guard;
    logic [15:0] app;
    logic [79:0] ref_tag;
    logic [79:0] want_ref;
    logic [31:0] stored_guard;
    bit ref_ones;
    bit escaped;
    int spoil;
    for (int beat = 0; beat < data_bytes / 64; beat++) begin
      logic [HDATA_W-1:0] data = beat_data(tag, blk, beat);
      for (int i = 0; i < 64; i++) block.push_back(data[8*i+:8]);
    end
    for (int i = 0; i < md - pi_bytes; i++) block.push_back(8'($urandom));
    covered = block;
    guard = ctl.guard32 ? crc32c(covered) : {16'h0, crc16_t10(covered)};
    want_ref = ctl.ref_tag + 80'(blk);
    if (!ctl.guard32) want_ref = {48'h0, want_ref[31:0]};
    app = ctl.app_tag;
    ref_tag = want_ref;
    stored_guard = guard;
    spoil = $urandom_range(0, 11);
    case (spoil)
      0: stored_guard ^= 32'(1) << $urandom_range(0, ctl.guard32 ? 31 : 15);
      1: app ^= 16'(1) << $urandom_range(0, 15);
      2: ref_tag ^= 80'(1) << $urandom_range(0, ctl.guard32 ? 79 : 31);
      3: begin
        // Disable value with a bad Guard, all-ones reference tag for Type 3
        app = 16'hFFFF;
        stored_guard ^= 32'h1;
        if (ctl.pi_type == 3) ref_tag = ctl.guard32 ? '1 : {48'h0, 32'hFFFF_FFFF};
      end
      4: begin
        stored_guard ^= 32'h2;
        app ^= 16'h8000;
      end
      default: ;
    endcase
    if (ctl.guard32) begin
      for (int i = 3; i >= 0; i--) block.push_back(stored_guard[8*i+:8]);
      for (int i = 1; i >= 0; i--) block.push_back(app[8*i+:8]);
      for (int i = 9; i >= 0; i--) block.push_back(ref_tag[8*i+:8]);
    end else begin
      for (int i = 1; i >= 0; i--) block.push_back(stored_guard[8*i+:8]);
      for (int i = 1; i >= 0; i--) block.push_back(app[8*i+:8]);
      for (int i = 3; i >= 0; i--) block.push_back(ref_tag[8*i+:8]);
    end
    images[image_key(tag, blk)] = block;
    pi_blocks++;

    // Expected outcome from the stored fields, by the rules of the checks
    if (item.uncorr || item.dealloc) return 8'h00;
    ref_ones = ctl.guard32 ? (ref_tag == '1) : (ref_tag[31:0] == 32'hFFFF_FFFF);
    escaped  = (app == 16'hFFFF) && ((ctl.pi_type != 3) || ref_ones);
    if (escaped) begin
      pi_errors_planned["escaped"]++;
      return 8'h00;
    end
    if (ctl.chk_guard && stored_guard != guard) begin
      pi_errors_planned["guard"]++;
      return SC_GUARD_CHECK;
    end
    if (ctl.chk_app && ((app ^ ctl.app_tag) & ctl.app_mask) != 0) begin
      pi_errors_planned["app"]++;
      return SC_APPTAG_CHECK;
    end
    if (ctl.chk_ref && ctl.pi_type != 3 && ref_tag != want_ref) begin
      pi_errors_planned["ref"]++;
      return SC_REFTAG_CHECK;
    end
    if (ctl.chk_ref && ctl.pi_type == 3 && ref_tag != want_ref) pi_errors_planned["type3_ref"]++;
    return 8'h00;
  endfunction

  task automatic send_command(input int tenant = -1);
    int tag;
    med_cmd_t next;
    tag = free_tags.pop_front();
    next = '0;
    next.tag = tag_t'(tag);
    next.tenant = tenant_t'((tenant < 0) ? $urandom_range(0, BENCH_TENANTS - 1) : tenant);
    case ($urandom_range(
        0, 4
    ))
      0: next.op = POP_WRITE;
      1: next.op = POP_FLUSH;
      default: next.op = POP_READ;
    endcase
    next.ns = ns_t'($urandom_range(0, NUM_NS - 1));
    next.slba = {$urandom(), $urandom()};
    next.nlb = (next.op == POP_FLUSH) ? '0 : NLB_W'($urandom_range(0, 6));
    next.fua = $urandom_range(0, 1);
    next.lr = $urandom_range(0, 1);
    tags[tag] = '{default: '0};
    tags[tag].busy = 1'b1;
    tags[tag].op = next.op;
    tags[tag].ns = int'(next.ns);
    tags[tag].blocks = int'(next.nlb) + 1;
    tags[tag].fail_blk = -1;
    tags[tag].ctl = plan_pi_ctl(int'(next.ns), next.slba);
    case ($urandom_range(
        0, 9
    ))
      0: tags[tag].status = MST_WRITE_FAULT;
      1: tags[tag].status = MST_UNRECOVERED_READ;
      2: tags[tag].status = ($urandom_range(0, 1) != 0) ? MST_ABORTED : MST_INTERNAL;
      default: tags[tag].status = MST_OK;
    endcase
    sent[tag] = next;
    tenant_order[int'(next.tenant)].push_back(tag);
    cmd_queue.push_back(next);
  endtask

  task automatic run_phase(input string name, input int count, input int stalls);
    int issued;
    stall_pct = stalls;
    issued = 0;
    $display("phase %s: %0d commands, %0d%% stalls", name, count, stalls);
    while (issued < count) begin
      if (free_tags.size() != 0 && cmd_queue.size() < 4) begin
        send_command();
        issued++;
      end
      @(posedge clk);
    end
    while (free_tags.size() != NUM_TAG && cycle < 5_000_000) @(posedge clk);
    $display("phase %s done: %0d events, %0d beats checked, %0d error beats, %0d pattern beats",
             name, done_count, beats_checked, error_blocks, filled_beats);
  endtask

  // Flood one tenant behind a small MEDIA_CAP and time another tenant's single commands from
  // intake to request
  task automatic isolation_phase(input int count, input int bound);
    int issued;
    int flood;
    stall_pct = 0;
    issued = 0;
    flood = 0;
    watch_tenant = 1;
    watch_worst = 0;
    watch_count = 0;
    $display("phase isolation: tenant 0 floods at MEDIA_CAP 4096, tenant 1 sends %0d single commands",
             count);
    while (issued < count) begin
      if (free_tags.size() > 8 && cmd_queue.size() < 4) begin
        if (cycle % 64 == 0) begin
          send_command(1);
          issued++;
        end else begin
          send_command(0);
          flood++;
        end
      end
      @(posedge clk);
    end
    while (free_tags.size() != NUM_TAG && cycle < 20_000_000) @(posedge clk);
    $display("phase isolation done: %0d flood commands, %0d commands of tenant 1, worst %0d cycles from intake to request (bound %0d)",
             flood, watch_count, watch_worst, bound);
    if (watch_count != count) fail("isolation: requests of tenant 1 missing");
    if (watch_worst > bound) fail("isolation: tenant 1 waited past its bound");
    watch_tenant = -1;
  endtask

  // Drop the instance's side of the model when its reset begins
  function automatic void forget_instance();
    for (int t = 0; t < NUM_TENANT; t++) begin
      owed_units[t] = 0;
      tenant_order[t].delete();
    end
    cmd_queue.delete();
    beat_expect.delete();
    write_order.delete();
    free_tags.delete();
    for (int t = 0; t < NUM_TAG; t++) begin
      free_tags.push_back(t);
      tags[t] = '{default: '0};
    end
  endfunction

  // Reset the unit alone and check the first cycle after release
  task automatic pulse_reset(input string name);
    bit beat_held;
    bit rsp_held;
    int cycles_in_reset;

    // Assert the reset with the flops of a rising edge, then take stock at the falling edge
    @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    generation++;
    forget_instance();
    beat_held = med_rd_tvalid;
    rsp_held = med_rsp_valid;
    cycles_in_reset = $urandom_range(1, 6);
    repeat (cycles_in_reset) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!med_rd_tready || !med_rsp_ready) fail($sformatf("%s: ready low in the first cycle after reset", name));
    if (beat_held && !med_rd_tvalid) fail($sformatf("%s: backend withdrew its read beat", name));
    if (rsp_held && !med_rsp_valid) fail($sformatf("%s: backend withdrew its response", name));
    $display("  %s: reset for %0d cycles, read beat offered %0d, response offered %0d", name,
             cycles_in_reset, beat_held, rsp_held);
  endtask

  // Wait for the drain to end
  task automatic wait_drain(input string name);
    int waited = 0;
    while (drain_busy && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (drain_busy) fail($sformatf("%s: drain did not end", name));
    $display("  %s: drain ended after %0d cycles, %0d old beats and %0d old responses dropped so far",
             name, waited, drained_beats, drained_responses);
  endtask

  // Issue commands, then reset the unit with them in flight while the backend runs on
  task automatic reset_phase(input string name, input int count, input int stalls,
                             input bit wait_offers);
    int issued = 0;
    int waited = 0;
    stall_pct = stalls;
    $display("phase %s: reset after %0d commands, %0d%% stalls", name, count, stalls);
    while (issued < count) begin
      if (free_tags.size() != 0 && cmd_queue.size() < 4) begin
        send_command();
        issued++;
      end
      @(posedge clk);
    end
    if (wait_offers) begin
      while (!(med_rd_tvalid && med_rsp_valid) && waited < 50000) begin
        @(posedge clk);
        waited++;
      end
      if (!(med_rd_tvalid && med_rsp_valid)) fail($sformatf("%s: no beat and response offered together", name));
    end
    pulse_reset(name);
    wait_drain(name);
    run_phase({name, ", traffic after the drain"}, count, stalls);
  endtask

  initial begin
    int count;
    if (!$value$plusargs("cmds=%d", count)) count = 3000;
    errors = 0;
    cycle  = 0;
    for (int t = 0; t < NUM_TAG; t++) begin
      free_tags.push_back(t);
      tags[t] = '{default: '0};
    end
    watch_tenant = -1;
    for (int t = 0; t < NUM_TENANT; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].media_cap = 21'd131072;
    end
    // Caps of the bench tenants: the reset value, two small ones and one below a block
    tenant_cfg[1].media_cap = 21'd8192;
    tenant_cfg[2].media_cap = 21'd1024;
    tenant_cfg[3].media_cap = 21'd100;
    for (int n = 0; n < NUM_NS; n++) begin
      ns_cfg[n] = '0;
      ns_cfg[n].valid = 1'b1;
      ns_cfg[n].dulbe = $urandom_range(0, 1);
      ns_cfg[n].read_pattern = $urandom();
    end
    rst_n = 1'b0;
    backend_rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    backend_rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    wait_drain("first drain");

    run_phase("flowing", count, 5);
    run_phase("stalled", count / 2, 60);
    $display("  %0d requests sent with more than half their tenant's MEDIA_CAP outstanding", cap_holds);

    // One tenant's backlog at its cap never holds another tenant's request
    tenant_cfg[0].media_cap = 21'd4096;
    isolation_phase(count / 20, 24);
    tenant_cfg[0].media_cap = 21'd131072;

    // Resets of the unit alone
    reset_phase("reset with a beat and a response offered", count / 4, 20, 1'b1);
    cut_packets = 1'b1;
    reset_phase("reset with packets cut short in the drain", count / 4, 5, 1'b0);
    cut_packets = 1'b0;

    $display("phase reset in a drain");
    repeat (200) begin
      if (free_tags.size() != 0 && cmd_queue.size() < 4) send_command();
      @(posedge clk);
    end
    hold_ack = 1'b1;
    pulse_reset("first reset");
    while (!med_drain_req) @(posedge clk);
    repeat ($urandom_range(0, 3)) @(posedge clk);
    pulse_reset("second reset before the acknowledge");
    hold_ack = 1'b0;
    wait_drain("reset in a drain");
    run_phase("reset in a drain, traffic after the drain", count / 8, 5);

    $display("phase reset under a lingering acknowledge");
    ack_linger = 30;
    pulse_reset("first reset");
    while (drain_busy) @(posedge clk);
    pulse_reset("second reset with the acknowledge still high");
    if (!med_drain_ack) fail("acknowledge fell before the second reset could see it");
    while (med_drain_ack) begin
      @(posedge clk);
      if (med_drain_req) fail("drain requested while the old acknowledge was high");
    end
    wait_drain("lingering acknowledge");
    run_phase("lingering acknowledge, traffic after the drain", count / 8, 5);
    $display("  %0d drains answered", drains);

    // Check the bitwise CRCs against their published check values first
    begin
      byte unsigned check[$];
      automatic string text = "123456789";
      for (int i = 0; i < text.len(); i++) check.push_back(text[i]);
      if (crc16_t10(check) != 16'hD0DB || crc32c(check) != 32'hE306_9283)
        fail("reference CRCs miss their check values");
    end
    for (int n = 0; n < NUM_NS; n++) begin
      ns_cfg[n].pi_type = 2'(1 + n % 3);
      ns_cfg[n].guard32 = (n / 3) % 2;
      ns_cfg[n].lba_4k  = (n % 4 == 3);
      case (n % 5)
        0, 1: ns_cfg[n].md_bytes = ns_cfg[n].guard32 ? 7'd16 : 7'd8;
        2: ns_cfg[n].md_bytes = 7'd16;
        3: ns_cfg[n].md_bytes = 7'd24;
        default: ns_cfg[n].md_bytes = 7'd64;
      endcase
    end
    repeat (5) @(posedge clk);
    run_phase("protection", count / 2, 5);
    run_phase("protection stalled", count / 4, 50);
    $display(
        "  %0d PI blocks built, outcomes planned: %0d guard, %0d app, %0d ref, %0d disabled, %0d type 3 reference mismatches ignored",
        pi_blocks, pi_errors_planned["guard"], pi_errors_planned["app"], pi_errors_planned["ref"],
        pi_errors_planned["escaped"], pi_errors_planned["type3_ref"]);

    $display("  finished at cycle %0d", cycle);
    if (errors == 0 && free_tags.size() == NUM_TAG && beat_expect.size() == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors, %0d tags out)", errors, NUM_TAG - free_tags.size());
    end
    $finish;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
