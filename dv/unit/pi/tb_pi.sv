// Protection engine unit testbench

module tb_pi;
  import fxn_pkg::*;
  import fxn_tb_pi_ref_pkg::*;

  typedef logic [7:0] user_t;

  typedef struct {
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0] meta;
    logic first;
    logic last;
    pi_ctl_t ctl;
    user_t user;
    logic [META_W-1:0] out_meta;
    pi_err_t out_err;
    int block;
    int beat;
    longint accepted_at;
    int gap_before;
  } beat_t;

  typedef struct {
    logic guard;
    logic app;
    logic ref_tag;
  } corrupt_t;

  localparam int MAX_PRINTED = 20;
  localparam int STALL_LIMIT = 20000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [HDATA_W-1:0] in_data;
  logic [META_W-1:0] in_meta;
  logic in_first;
  logic in_last;
  pi_ctl_t in_ctl;
  user_t in_user;
  logic out_valid;
  logic out_ready;
  logic [HDATA_W-1:0] out_data;
  logic [META_W-1:0] out_meta;
  logic out_first;
  logic out_last;
  user_t out_user;
  pi_err_t out_err;

  fxn_pi #(
      .CTL_T (pi_ctl_t),
      .USER_T(user_t)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .in_meta(in_meta),
      .in_first(in_first),
      .in_last(in_last),
      .in_ctl(in_ctl),
      .in_user(in_user),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .out_meta(out_meta),
      .out_first(out_first),
      .out_last(out_last),
      .out_user(out_user),
      .out_err(out_err)
  );

  beat_t drive_queue[$];
  beat_t expect_queue[$];
  beat_t presented;
  longint cycle;
  longint last_progress;
  int errors;
  int printed;
  int blocks_made;
  int blocks_checked;
  int beats_checked;
  int flagged[3];
  int ready_pct;
  int gap_pct;
  bit release_preload;
  int reset_accept_wait;
  int reset_ready_wait;
  bit in_reset;
  bit measure;
  longint first_out_cycle;
  longint last_out_cycle;
  int measured_beats;
  int in_stalls;
  int latency_seen;
  bit latency_known;
  bit latency_fixed;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (printed < MAX_PRINTED) $error("%0d: %s", cycle, message);
    printed++;
  endtask

  function automatic string describe(input pi_ctl_t ctl);
    return $sformatf(
        "mode %s type %0d guard%0d %0d+%0d chk %b%b%b app %04h mask %04h ref %020h",
        ctl.mode.name(),
        ctl.pi_type,
        ctl.guard32 ? 32 : 16,
        block_bytes(
            ctl.lba_4k
        ),
        ctl.md_bytes,
        ctl.chk_guard,
        ctl.chk_app,
        ctl.chk_ref,
        ctl.app_tag,
        ctl.app_mask,
        ctl.ref_tag
    );
  endfunction

  // Block stimulus

  function automatic pi_byte_q_t random_bytes(input int count, input int fill);
    pi_byte_q_t bytes;
    for (int i = 0; i < count; i++) begin
      case (fill)
        1: bytes.push_back(8'h00);
        2: bytes.push_back(8'hFF);
        3: bytes.push_back(8'(i));
        default: bytes.push_back(8'($urandom));
      endcase
    end
    return bytes;
  endfunction

  function automatic pi_ctl_t base_ctl(input pi_mode_e mode, input logic [1:0] pi_type,
                                       input logic guard32, input logic lba_4k, input int md_bytes,
                                       input logic [2:0] checks);
    pi_ctl_t ctl;
    ctl = '0;
    ctl.mode = mode;
    ctl.pi_type = pi_type;
    ctl.guard32 = guard32;
    ctl.lba_4k = lba_4k;
    ctl.md_bytes = 7'(md_bytes);
    {ctl.chk_guard, ctl.chk_app, ctl.chk_ref} = checks;
    ctl.ref_tag = {16'($urandom), $urandom, $urandom};
    ctl.app_tag = 16'($urandom);
    case ($urandom_range(
        0, 3
    ))
      0: ctl.app_mask = 16'h0000;
      1: ctl.app_mask = 16'($urandom);
      default: ctl.app_mask = 16'hFFFF;
    endcase
    return ctl;
  endfunction

  // Store a PI that matches the settings, then spoil the fields asked for
  function automatic void store_pi(input pi_byte_q_t data, inout pi_byte_q_t meta,
                                   input pi_ctl_t ctl, input corrupt_t corrupt);
    pi_fields_t fields;
    fields = '0;
    fields.guard = pi_guard(data, meta, ctl.guard32);
    fields.app_tag = ctl.app_tag;
    fields.ref_tag = ctl.guard32 ? ctl.ref_tag : {48'h0, ctl.ref_tag[31:0]};
    if (corrupt.guard) fields.guard ^= 32'h1 << $urandom_range(0, ctl.guard32 ? 31 : 15);
    if (corrupt.app) fields.app_tag ^= 16'h1 << $urandom_range(0, 15);
    if (corrupt.ref_tag) fields.ref_tag ^= 80'h1 << $urandom_range(0, ctl.guard32 ? 79 : 31);
    pi_pack(meta, fields, ctl.guard32);
  endfunction

  function automatic corrupt_t random_corrupt(input int pct);
    corrupt_t corrupt;
    corrupt.guard = $urandom_range(0, 99) < pct;
    corrupt.app = $urandom_range(0, 99) < pct;
    corrupt.ref_tag = $urandom_range(0, 99) < pct;
    return corrupt;
  endfunction

  // Queue the beats of one block with what must leave for each
  task automatic queue_block(input pi_ctl_t ctl, input pi_byte_q_t data, input pi_byte_q_t meta);
    /*verilator no_inline_task*/
    pi_byte_q_t meta_out;
    pi_err_t err;
    user_t user;
    int beats;
    beat_t beat;

    err   = pi_ref_block(data, meta, ctl, meta_out);
    user  = user_t'($urandom);
    beats = int'(block_beats(ctl.lba_4k));
    for (int k = 0; k < beats; k++) begin
      beat.data = pi_beat_data(data, k);
      beat.meta = pi_beat_meta(meta, ctl.lba_4k, k);
      beat.first = k == 0;
      beat.last = k == beats - 1;
      beat.ctl = ctl;
      beat.user = user;
      beat.out_meta = pi_beat_meta(meta_out, ctl.lba_4k, k);
      beat.out_err = beat.last ? err : '0;
      beat.block = blocks_made;
      beat.beat = k;
      beat.accepted_at = 0;
      beat.gap_before = 0;
      drive_queue.push_back(beat);
    end
    blocks_made++;
  endtask

  // Random data and metadata, with a stored PI that may be spoiled in check mode
  task automatic make_block(input pi_ctl_t ctl, input int corrupt_pct);
    /*verilator no_inline_task*/
    pi_byte_q_t data;
    pi_byte_q_t meta;
    int fill;
    fill = $urandom_range(0, 9) < 8 ? 0 : $urandom_range(1, 3);
    data = random_bytes(block_bytes(ctl.lba_4k), fill);
    meta = random_bytes(int'(ctl.md_bytes), 0);
    if (ctl.mode == PI_CHECK) store_pi(data, meta, ctl, random_corrupt(corrupt_pct));
    queue_block(ctl, data, meta);
  endtask

  function automatic pi_ctl_t random_ctl();
    pi_mode_e mode;
    logic guard32;
    int md_bytes;
    int pi_bytes;
    case ($urandom_range(
        0, 2
    ))
      0: mode = PI_PASS;
      1: mode = PI_CHECK;
      default: mode = PI_INSERT;
    endcase
    guard32  = 1'($urandom);
    pi_bytes = int'(pi_size(guard32));
    if (mode == PI_PASS) md_bytes = 8 * $urandom_range(0, 8);
    else md_bytes = 8 * $urandom_range(pi_bytes / 8, 8);
    return base_ctl(
        mode,
        2'($urandom_range(
            mode == PI_PASS ? 0 : 1, 3
        )),
        guard32,
        1'($urandom),
        md_bytes,
        3'($urandom)
    );
  endfunction

  // Input driver

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      if (release_preload && drive_queue.size() != 0) begin
        release_preload = 1'b0;
        presented = drive_queue.pop_front();
        in_valid <= 1'b1;
        in_data  <= presented.data;
        in_meta  <= presented.meta;
        in_first <= presented.first;
        in_last  <= presented.last;
        in_ctl   <= presented.ctl;
        in_user  <= presented.user;
      end
    end else begin
      if (in_valid && in_ready) begin
        presented.accepted_at = cycle;
        expect_queue.push_back(presented);
        in_valid <= 1'b0;
      end
      if (in_valid && !in_ready && measure) in_stalls++;
      if ((!in_valid || in_ready) && drive_queue.size() != 0 && drive_queue[0].gap_before > 0) begin
        drive_queue[0].gap_before--;
      end else if ((!in_valid || in_ready) && drive_queue.size() != 0 && $urandom_range(
              0, 99
          ) >= gap_pct) begin
        presented = drive_queue.pop_front();
        in_valid <= 1'b1;
        in_data  <= presented.data;
        in_meta  <= presented.meta;
        in_first <= presented.first;
        in_last  <= presented.last;
        in_ctl   <= presented.ctl;
        in_user  <= presented.user;
      end
    end
  end

  // Output backpressure

  always @(posedge clk) begin
    out_ready <= $urandom_range(0, 99) < ready_pct;
  end

  // Scoreboard

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!in_reset && out_valid) fail("out_valid during reset");
    end else begin
      if (out_valid && expect_queue.size() == 0) begin
        fail("out_valid with no beat in flight");
      end else if (out_valid && out_ready) begin
        beat_t want;
        want = expect_queue.pop_front();
        check_beat(want);
        last_progress = cycle;
        if (measure) begin
          if (measured_beats == 0) first_out_cycle = cycle;
          last_out_cycle = cycle;
          measured_beats++;
          if (!latency_known) begin
            latency_seen  = int'(cycle - want.accepted_at);
            latency_known = 1'b1;
          end else if (latency_seen != int'(cycle - want.accepted_at)) begin
            latency_fixed = 1'b0;
          end
        end
      end
      if (expect_queue.size() == 0 && drive_queue.size() == 0) last_progress = cycle;
    end
  end

  task automatic check_beat(input beat_t want);
    string where;
    where = $sformatf("block %0d beat %0d (%s)", want.block, want.beat, describe(want.ctl));
    beats_checked++;
    if (out_data !== want.data) fail($sformatf("%s: data differs", where));
    if (out_meta !== want.out_meta) begin
      fail($sformatf(
           "%s: metadata lane expected %016h, seen %016h, sent %016h",
           where,
           want.out_meta,
           out_meta,
           want.meta
           ));
    end
    if (out_first !== want.first || out_last !== want.last) begin
      fail($sformatf(
           "%s: first/last expected %b%b, seen %b%b",
           where,
           want.first,
           want.last,
           out_first,
           out_last
           ));
    end
    if (out_user !== want.user) begin
      fail($sformatf("%s: user expected %02h, seen %02h", where, want.user, out_user));
    end
    if (out_err !== want.out_err) begin
      fail($sformatf("%s: err (guard, app, ref) expected %b, seen %b", where, want.out_err, out_err
           ));
    end
    if (want.last) begin
      blocks_checked++;
      if (want.out_err.guard) flagged[0]++;
      if (want.out_err.app) flagged[1]++;
      if (want.out_err.ref_tag) flagged[2]++;
    end
  endtask

  // Held output must not change until taken
  property held_until_taken;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
        {out_data, out_meta, out_first, out_last, out_user, out_err}
    );
  endproperty

  assert property (held_until_taken)
  else fail("output changed or dropped while out_ready was low");

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > longint'(STALL_LIMIT)) begin
      $fatal(1, "%0d: no output for %0d cycles with %0d beats in flight and %0d to send", cycle,
             STALL_LIMIT, expect_queue.size(), drive_queue.size());
    end
  end

  // Test steps

  task automatic wait_drained(input string step);
    /*verilator no_inline_task*/
    while (drive_queue.size() != 0 || in_valid || expect_queue.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    $display("[%0d] %s: %0d blocks, %0d beats checked, %0d errors", cycle, step, blocks_checked,
             beats_checked, errors);
  endtask

  // Every format, mode, type and check setting, back to back
  task automatic run_sweep();
    /*verilator no_inline_task*/
    $display("[%0d] sweep: every format, mode and check setting", cycle);
    ready_pct = 100;
    gap_pct   = 0;
    for (int lba_4k = 0; lba_4k < 2; lba_4k++) begin
      for (int guard32 = 0; guard32 < 2; guard32++) begin
        for (int md = 0; md <= 64; md += 8) begin
          for (int pi_type = 0; pi_type < 4; pi_type++) begin
            make_block(base_ctl(PI_PASS, 2'(pi_type), 1'(guard32), 1'(lba_4k), md, 3'($urandom)),
                       0);
            if (md < int'(pi_size(1'(guard32))) || pi_type == 0) continue;
            make_block(base_ctl(PI_INSERT, 2'(pi_type), 1'(guard32), 1'(lba_4k), md, 3'($urandom)),
                       0);
            for (int checks = 0; checks < 8; checks++) begin
              make_block(base_ctl(PI_CHECK, 2'(pi_type), 1'(guard32), 1'(lba_4k), md, 3'(checks)),
                         30);
            end
          end
        end
        wait_drained($sformatf(
                     "sweep of %0d-byte blocks, %0db Guard", lba_4k ? 4096 : 512, guard32 ? 32 : 16
                     ));
      end
    end
  endtask

  // Escape values, masks and a type 0 check
  task automatic escape_block(input logic [1:0] pi_type, input logic guard32, input logic lba_4k,
                              input logic [15:0] app_stored, input logic [PI_REF_W-1:0] ref_stored,
                              input logic spoil_guard, input logic [15:0] mask,
                              input pi_err_t expect_err);
    /*verilator no_inline_task*/
    pi_ctl_t ctl;
    pi_byte_q_t data;
    pi_byte_q_t meta;
    pi_byte_q_t meta_out;
    pi_fields_t fields;
    pi_err_t err;
    ctl = base_ctl(PI_CHECK, pi_type, guard32, lba_4k, 8 * $urandom_range(pi_size(guard32) / 8, 8),
                   3'b111);
    ctl.app_tag = 16'h8000;
    ctl.app_mask = mask;
    data = random_bytes(block_bytes(lba_4k), 0);
    meta = random_bytes(int'(ctl.md_bytes), 0);
    fields = '0;
    fields.guard = pi_guard(data, meta, guard32) ^ (spoil_guard ? 32'h0000_0100 : 32'h0);
    fields.app_tag = app_stored;
    fields.ref_tag = guard32 ? ref_stored : {48'h0, ref_stored[31:0]};
    pi_pack(meta, fields, guard32);
    err = pi_ref_block(data, meta, ctl, meta_out);
    if (err != expect_err) begin
      fail($sformatf(
           "model: escape case (%s) stored app %04h ref %020h gives %b, want %03b",
           describe(
               ctl
           ),
           app_stored,
           ref_stored,
           err,
           expect_err
           ));
    end
    queue_block(ctl, data, meta);
  endtask

  task automatic run_escape();
    /*verilator no_inline_task*/
    logic [PI_REF_W-1:0] ones;
    logic [PI_REF_W-1:0] low_ones;
    ones = '1;
    low_ones = {48'h0, 32'hFFFF_FFFF};
    $display("[%0d] escape: FFFFh application tags, all-ones reference tags and masks", cycle);
    ready_pct = 70;
    gap_pct   = 20;
    for (int pass = 0; pass < 4; pass++) begin
      logic lba_4k;
      lba_4k = pass[0];
      for (int guard32 = 0; guard32 < 2; guard32++) begin
        // Types 1 and 2 escape on the application tag alone, even with a bad Guard
        for (int pi_type = 1; pi_type <= 2; pi_type++) begin
          escape_block(2'(pi_type), 1'(guard32), lba_4k, 16'hFFFF, 80'h1234, 1'b1, 16'hFFFF,
                       3'b000);
          escape_block(2'(pi_type), 1'(guard32), lba_4k, 16'hFFFE, 80'h1234, 1'b1, 16'hFFFF,
                       3'b111);
          escape_block(2'(pi_type), 1'(guard32), lba_4k, 16'h7FFF, ones, 1'b1, 16'h8000, 3'b111);
        end

        // Type 3 needs both tags at all ones
        escape_block(2'd3, 1'(guard32), lba_4k, 16'hFFFF, ones, 1'b1, 16'hFFFF, 3'b000);
        escape_block(2'd3, 1'(guard32), lba_4k, 16'hFFFF, 80'h1, 1'b1, 16'hFFFF, 3'b110);
        escape_block(2'd3, 1'(guard32), lba_4k, 16'hFFFE, ones, 1'b1, 16'hFFFF, 3'b110);
        escape_block(2'd3, 1'(guard32), lba_4k, 16'hFFFF, low_ones, 1'b1, 16'hFFFF,
                     guard32 ? 3'b110 : 3'b000);
        escape_block(2'd3, 1'(guard32), lba_4k, 16'hFFFF, ones ^ (80'h1 << 79), 1'b1, 16'hFFFF,
                     guard32 ? 3'b110 : 3'b000);

        // Type 0 has no escape
        escape_block(2'd0, 1'(guard32), lba_4k, 16'hFFFF, ones, 1'b1, 16'hFFFF, 3'b110);
      end
    end

    // Masks decide which application tag bits count
    for (int trial = 0; trial < 48; trial++) begin
      pi_ctl_t ctl;
      pi_byte_q_t data;
      pi_byte_q_t meta;
      ctl = random_ctl();
      ctl.mode = PI_CHECK;
      if (ctl.pi_type == 0) ctl.pi_type = 2'd1;
      if (ctl.md_bytes < pi_size(ctl.guard32)) ctl.md_bytes = 7'(pi_size(ctl.guard32));
      ctl.chk_app = 1'b1;
      ctl.app_mask = 16'h1 << (trial % 16);
      data = random_bytes(block_bytes(ctl.lba_4k), 0);
      meta = random_bytes(int'(ctl.md_bytes), 0);
      store_pi(data, meta, ctl, '{guard: 1'b0, app: 1'b1, ref_tag: 1'b0});
      queue_block(ctl, data, meta);
    end
    wait_drained("escape");
  endtask

  // Mixed formats with backpressure and input gaps
  task automatic run_random(input int blocks);
    /*verilator no_inline_task*/
    $display("[%0d] random: %0d blocks of mixed formats", cycle, blocks);
    for (int i = 0; i < blocks; i++) begin
      if (i % 100 == 0) begin
        ready_pct = $urandom_range(30, 100);
        gap_pct   = $urandom_range(0, 50);
      end
      make_block(random_ctl(), 25);
      while (drive_queue.size() > 512) @(posedge clk);
      if (i % 200 == 199) $display("[%0d] random: %0d blocks queued", cycle, i + 1);
    end
    wait_drained("random");
  endtask

  // Reset in mid-stream, and a block in the first cycle after it
  task automatic run_reset(input int rounds);
    /*verilator no_inline_task*/
    $display("[%0d] reset: %0d resets in mid-stream", cycle, rounds);
    for (int round = 0; round < rounds; round++) begin
      ready_pct = $urandom_range(40, 100);
      gap_pct   = $urandom_range(0, 30);
      repeat (6) make_block(random_ctl(), 25);
      repeat ($urandom_range(3, 150)) @(posedge clk);
      reset_accept_wait = 0;
      reset_ready_wait  = 0;
      apply_reset_with_block($urandom_range(1, 4));
      repeat (3) make_block(random_ctl(), 25);
      wait_drained($sformatf(
                   "reset round %0d, in_ready low %0d cycles after release (%0d with out_ready)",
                   round,
                   reset_accept_wait,
                   reset_ready_wait
                   ));
    end
  endtask

  task automatic apply_reset_with_block(input int cycles);
    /*verilator no_inline_task*/
    pi_ctl_t ctl;

    // Assert the reset with the flops of a rising edge, then tidy up at the falling edge
    @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    in_reset = 1'b1;
    drive_queue.delete();
    expect_queue.delete();
    @(negedge clk);
    in_reset = 1'b0;
    repeat (cycles) @(negedge clk);
    ctl = random_ctl();
    make_block(ctl, 25);
    release_preload = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
    if (!in_valid || !in_first) fail("reset: first beat not presented at the first cycle");
    @(posedge clk);
    while (!in_ready) begin
      reset_accept_wait++;
      if (out_ready) reset_ready_wait++;
      @(posedge clk);
    end
  endtask

  // Gaps placed around the PI beats, with and without backpressure
  task automatic run_gaps();
    /*verilator no_inline_task*/
    pi_ctl_t ctl;
    int beats;
    int index;
    $display("[%0d] gaps: idle cycles before the PI beats and the next block", cycle);
    gap_pct = 0;
    for (int stall = 0; stall < 2; stall++) begin
      ready_pct = stall ? 60 : 100;
      for (int format = 0; format < 5; format++) begin
        for (int mode = 0; mode < 2; mode++) begin
          for (int position = 0; position < 3; position++) begin
            for (int gap = 1; gap <= 7; gap++) begin
              case (format)
                0: ctl = base_ctl(PI_PASS, 2'd1, 1'b1, 1'b0, 64, 3'b111);
                1: ctl = base_ctl(PI_PASS, 2'd1, 1'b1, 1'b0, 16, 3'b111);
                2: ctl = base_ctl(PI_PASS, 2'd2, 1'b0, 1'b0, 8, 3'b111);
                3: ctl = base_ctl(PI_PASS, 2'd1, 1'b0, 1'b0, 64, 3'b111);
                default: ctl = base_ctl(PI_PASS, 2'd3, 1'b1, 1'b1, 64, 3'b111);
              endcase
              ctl.mode = mode == 0 ? PI_INSERT : PI_CHECK;
              make_block(ctl, 20);
              beats = int'(block_beats(ctl.lba_4k));
              index = drive_queue.size() - beats + (position == 0 ? beats - 1 : beats - 2);
              if (position == 2) begin
                make_block(ctl, 20);
                index = drive_queue.size() - beats;
              end
              drive_queue[index].gap_before = gap;
            end
          end
        end
      end
      wait_drained(stall ? "gaps with backpressure" : "gaps");
    end
  endtask

  // Back-to-back blocks must leave one beat a cycle
  task automatic run_rate(input int blocks);
    /*verilator no_inline_task*/
    int total;
    $display("[%0d] rate: %0d back-to-back blocks with out_ready high", cycle, blocks);
    ready_pct = 100;
    gap_pct = 0;
    total = 0;
    for (int i = 0; i < blocks; i++) begin
      pi_ctl_t ctl;
      ctl = random_ctl();
      // Run the densest format in a row every so often
      if (i % 40 < 10) begin
        ctl = base_ctl(i % 2 ? PI_CHECK : PI_INSERT, 2'd1, 1'b1, 1'b0, 64, 3'b111);
      end
      make_block(ctl, 10);
      total += int'(block_beats(ctl.lba_4k));
    end
    measured_beats = 0;
    in_stalls = 0;
    latency_known = 1'b0;
    latency_fixed = 1'b1;
    measure = 1'b1;
    wait_drained("rate");
    measure = 1'b0;
    $display("[%0d] rate: %0d beats left over %0d cycles, %0d input stalls, latency %0d cycles%s",
             cycle, measured_beats, last_out_cycle - first_out_cycle + 1, in_stalls, latency_seen,
             latency_fixed ? "" : " (varies)");
    if (measured_beats != total)
      fail($sformatf("rate: %0d beats of %0d left", measured_beats, total));
    if (last_out_cycle - first_out_cycle + 1 != longint'(measured_beats)) begin
      fail($sformatf(
           "rate: %0d beats took %0d cycles, not one a cycle",
           measured_beats,
           last_out_cycle - first_out_cycle + 1
           ));
    end
    if (!latency_fixed) fail("rate: latency is not fixed");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    ready_pct = 100;
    gap_pct = 0;
    in_reset = 1'b1;
    repeat (2) @(negedge clk);
    in_reset = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;
    $display("[%0d] out of reset, test %s", cycle, test);

    if (test == "sweep" || test == "all") run_sweep();
    if (test == "escape" || test == "all") run_escape();
    if (test == "random" || test == "all") run_random(1000);
    if (test == "reset" || test == "all") run_reset(20);
    if (test == "gaps" || test == "all") run_gaps();
    if (test == "rate" || test == "all") run_rate(400);

    $display("[%0d] flags raised: guard %0d, app %0d, ref %0d", cycle, flagged[0], flagged[1],
             flagged[2]);
    if (errors == 0 && blocks_checked != 0) begin
      $display("%0d blocks, %0d beats checked", blocks_checked, beats_checked);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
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
