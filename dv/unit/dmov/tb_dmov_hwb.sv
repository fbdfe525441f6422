// Host write builder testbench

`timescale 1ns / 1ps

module tb_dmov_hwb;
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;

  localparam int BurstMax = 8;
  localparam int PageBytes = 4096;

  // One host segment, with the stream offset of its first byte
  typedef struct {
    longint unsigned addr;
    int length;
    bit last;
    bit err;
    bit bucket;
    int base;
  } segment_t;

  // One piece: its segments as the walker answered them, and its stream bytes
  typedef struct {
    int slot;
    int bytes;
    int drop_at;
    byte data[];
  } piece_t;

  // One turn of a piece, bytes start to stop, ended by a pause or by the piece end
  typedef struct {
    int piece;
    int start;
    int stop;
    bit pause;
    bit first;
  } turn_t;

  // One host write line, or the end marker of a piece
  typedef struct {
    bit marker;
    int slot;
    longint unsigned line;
    bit [HSTRB_W-1:0] strb;
    bit [HDATA_W-1:0] data;
  } write_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic in_valid;
  logic in_ready;
  dmov_chunk_t in_chunk;
  logic seg_valid;
  logic seg_ready;
  seg_t seg;
  logic burst_valid;
  logic burst_ready;
  dmov_burst_t burst;
  logic line_valid;
  logic line_ready;
  dmov_hline_t line;
  logic turn_end_valid;
  logic turn_end_pause;
  logic rest_valid;
  seg_t rest_seg;

  fxn_dmov_hwb #(
      .BURST_MAX(BurstMax)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_chunk(in_chunk),
      .seg_valid(seg_valid),
      .seg_ready(seg_ready),
      .seg(seg),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst(burst),
      .line_valid(line_valid),
      .line_ready(line_ready),
      .line(line),
      .turn_end_valid(turn_end_valid),
      .turn_end_pause(turn_end_pause),
      .rest_valid(rest_valid),
      .rest_seg(rest_seg)
  );

  // Reference state
  piece_t pieces[$];
  segment_t answers[$][$];
  segment_t ring[$][$];
  segment_t held[int];
  turn_t turns[$];
  dmov_chunk_t chunks[$];
  write_t expected[$];
  dmov_burst_t bursts_seen[$];
  dmov_hline_t lines_seen[$];

  int errors = 0;
  int cycle = 0;
  int seg_turn = 0;
  int ended_turns = 0;
  int present_piece = -1;
  int seg_gap = 0;
  int chunk_gap_pct = 0;
  int seg_gap_pct = 0;
  int line_ready_pct = 100;
  int burst_ready_pct = 100;
  int lines_checked = 0;
  int rests_checked = 0;
  int pause_offers = 0;

  // Line timing of the full-rate phase
  bit timing = 1'b0;
  int piece_lines = 0;
  int piece_last = 0;
  int timed_pieces = 0;
  int timed_gaps = 0;
  int timed_lines = 0;
  int timed_start = -1;
  int timed_stop = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    if (errors <= 10) $display("ERROR: [%0d] %s", cycle, text);
  endfunction

  // Place a segment of up to the given length inside one host page
  function automatic segment_t place_segment(int length, bit line_aligned);
    segment_t segment;
    longint unsigned page = longint'($urandom_range(1, 1 << 20)) * PageBytes;
    int offset = $urandom_range(0, PageBytes - length);
    if (line_aligned) offset = offset & ~63;
    segment.addr = page + offset;
    segment.length = length;
    segment.last = 1'b0;
    segment.err = 1'b0;
    segment.bucket = 1'b0;
    return segment;
  endfunction

  // Add a piece of random segments, with a bit bucket, drop, failing segment or surplus at will
  function automatic int add_piece(int bytes, int max_length, int bucket_pct, int drop_pct,
                                   int err_pct, int extra_pct);
    piece_t piece;
    segment_t list[$];
    int total = 0;
    int want = bytes;
    int err_at = -1;
    piece.slot = $urandom_range(0, (1 << SLOT_W) - 1);
    piece.bytes = bytes;
    piece.drop_at = bytes;
    piece.data = new[bytes];
    foreach (piece.data[b]) piece.data[b] = byte'($urandom());
    if ($urandom_range(1, 100) <= extra_pct) want = bytes + $urandom_range(1, 300);
    if ($urandom_range(1, 100) <= err_pct) err_at = $urandom_range(0, bytes - 1);
    else if ($urandom_range(1, 100) <= drop_pct) piece.drop_at = $urandom_range(0, bytes - 1);
    while (total < want) begin
      segment_t segment;
      int length = $urandom_range(1, max_length);
      if ($urandom_range(0, 3) == 0) length = 8 * $urandom_range(1, (max_length + 7) / 8);
      if (length > PageBytes) length = PageBytes;
      if (err_at >= 0 && total + length > err_at) break;
      segment = place_segment(length, 1'b0);
      segment.bucket = ($urandom_range(1, 100) <= bucket_pct);
      segment.base = total;
      total += length;
      list.push_back(segment);
    end
    if (err_at >= 0) begin
      segment_t segment = place_segment(0, 1'b0);
      segment.err = 1'b1;
      segment.base = total;
      list.push_back(segment);
    end
    list[$].last = 1'b1;
    pieces.push_back(piece);
    answers.push_back(list);
    ring.push_back(list);
    return pieces.size() - 1;
  endfunction

  // Add a piece of 4 KiB in Data Blocks over one page in order, or each at an offset of a page
  // of its own
  function automatic int add_block_piece(int block_bytes, int page_offset);
    piece_t piece;
    segment_t list[$];
    longint unsigned page = longint'($urandom_range(1, 1 << 20)) * PageBytes;
    piece.slot = $urandom_range(0, (1 << SLOT_W) - 1);
    piece.bytes = PageBytes;
    piece.drop_at = PageBytes;
    piece.data = new[PageBytes];
    foreach (piece.data[b]) piece.data[b] = byte'($urandom());
    for (int base = 0; base < PageBytes; base += block_bytes) begin
      segment_t segment;
      segment.addr = page + base;
      if (page_offset != 0) segment.addr = longint'($urandom_range(1, 1 << 20)) * PageBytes + page_offset;
      segment.length = block_bytes;
      segment.last = (base + block_bytes == PageBytes);
      segment.err = 1'b0;
      segment.bucket = 1'b0;
      segment.base = base;
      list.push_back(segment);
    end
    pieces.push_back(piece);
    answers.push_back(list);
    ring.push_back(list);
    return pieces.size() - 1;
  endfunction

  // Queue a turn's chunks, cut at the drop offset, and the writes it must give
  function automatic void add_turn(int index, int start, int stop, bit pause, bit first,
                                   int chunk_bytes);
    turn_t turn;
    int at = start;
    write_t current;
    bit open = 1'b0;
    int open_segment = -1;
    int k = 0;
    turn.piece = index;
    turn.start = start;
    turn.stop = stop;
    turn.pause = pause;
    turn.first = first;
    turns.push_back(turn);

    // Cut the bytes into chunks
    while (at < stop) begin
      dmov_chunk_t chunk;
      int length = (chunk_bytes > 0) ? chunk_bytes : $urandom_range(1, 64);
      if (at + length > stop) length = stop - at;
      if (at < pieces[index].drop_at && at + length > pieces[index].drop_at)
        length = pieces[index].drop_at - at;
      chunk = '0;
      chunk.length = 7'(length);
      chunk.slot = slot_t'(pieces[index].slot);
      chunk.drop = (at >= pieces[index].drop_at);
      for (int b = 0; b < length; b++) chunk.data[b*8+:8] = pieces[index].data[at+b];
      chunks.push_back(chunk);
      at += length;
    end
    begin
      dmov_chunk_t chunk = '0;
      chunk.is_end = 1'b1;
      chunk.pause = pause;
      chunk.slot = slot_t'(pieces[index].slot);
      chunks.push_back(chunk);
    end

    // Map each byte to its segment, and cut writes at segment, line and turn ends
    for (int b = start; b < stop; b++) begin
      segment_t segment;
      longint unsigned addr;
      while (k < answers[index].size() && !answers[index][k].err &&
             b >= answers[index][k].base + answers[index][k].length)
        k++;
      if (k >= answers[index].size() || answers[index][k].err) break;
      segment = answers[index][k];
      if (segment.bucket || b >= pieces[index].drop_at) begin
        if (open) expected.push_back(current);
        open = 1'b0;
        continue;
      end
      addr = segment.addr + longint'(b - segment.base);
      if (open && (k != open_segment || (addr & ~64'd63) != current.line)) begin
        expected.push_back(current);
        open = 1'b0;
      end
      if (!open) begin
        current = '{marker: 1'b0, slot: pieces[index].slot, line: addr & ~64'd63, strb: '0,
                    data: '0};
        open = 1'b1;
        open_segment = k;
      end
      current.strb[addr%64] = 1'b1;
      current.data[(addr%64)*8+:8] = pieces[index].data[b];
    end
    if (open) expected.push_back(current);
    if (!pause) expected.push_back('{marker: 1'b1, slot: pieces[index].slot, line: 0, strb: '0,
                                     data: '0});
  endfunction

  // Split a piece into turns at random pauses, none past its first dropped byte
  function automatic void split_piece(int index, int pauses, ref int cuts[$]);
    int limit = pieces[index].drop_at;
    cuts.delete();
    if (limit > pieces[index].bytes - 1) limit = pieces[index].bytes - 1;
    for (int p = 0; p < pauses && limit >= 1; p++) cuts.push_back($urandom_range(1, limit));
    cuts.sort();
    cuts = cuts.unique();
    cuts.push_back(pieces[index].bytes);
  endfunction

  // Chunk source
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid = 1'b0;
    end else if (!in_valid && chunks.size() != 0 && $urandom_range(1, 100) > chunk_gap_pct) begin
      in_valid = 1'b1;
      in_chunk = chunks[0];
    end
  end

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      void'(chunks.pop_front());
      in_valid <= 1'b0;
    end
  end

  // Segment source, a ring that serves turns in order and keeps the rest of a paused one. A
  // resumed turn is offered only once every turn before it has ended, and each pause leaves
  // the ring without a segment for a few cycles, as it drops what it had queued.
  always @(negedge clk) begin
    seg_valid = 1'b0;
    present_piece = -1;
    if (rst_n && seg_gap == 0 && seg_turn < turns.size() &&
        (turns[seg_turn].first || ended_turns >= seg_turn) &&
        ring[turns[seg_turn].piece].size() != 0 && $urandom_range(1, 100) > seg_gap_pct) begin
      automatic segment_t segment = ring[turns[seg_turn].piece][0];
      present_piece = turns[seg_turn].piece;
      seg_valid = 1'b1;
      seg = '0;
      seg.tag = tag_t'(present_piece);
      seg.addr = addr_t'(segment.addr);
      seg.length = SEG_LEN_W'(segment.length);
      seg.last = segment.last;
      seg.err = segment.err;
      seg.bucket = segment.bucket;
      seg.sgl = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (seg_gap != 0) seg_gap <= seg_gap - 1;

      // Take a segment into the builder
      if (seg_valid && seg_ready) begin
        automatic segment_t segment = ring[present_piece].pop_front();
        held[present_piece] = segment;
        if (turn_end_valid && turn_end_pause)
          fail("segment taken in the cycle of a pause");
        if (segment.last || segment.err) seg_turn <= seg_turn + 1;
      end
      if (seg_valid && turn_end_valid && turn_end_pause) pause_offers++;

      // End a turn, and keep the rest of a paused one
      if (turn_end_valid) begin
        turn_t turn;
        if (ended_turns >= turns.size()) begin
          fail("turn end without a turn");
        end else begin
          turn = turns[ended_turns];
          if (turn_end_pause != turn.pause) fail($sformatf("turn %0d ended with pause %0d", ended_turns,
                                                           turn_end_pause));
          if (turn.pause) check_rest(turn);
          if (turn.pause && seg_turn == ended_turns) seg_turn <= seg_turn + 1;
          if (turn.pause) seg_gap <= $urandom_range(1, 4);
        end
        ended_turns <= ended_turns + 1;
      end
    end
  end

  // Check the rest handed back at a pause against the segment the builder holds
  function automatic void check_rest(turn_t turn);
    int index = turn.piece;
    int at = turn.stop;
    bit want = 1'b0;
    segment_t rest;
    if (held.exists(index)) begin
      segment_t segment = held[index];
      if (at < segment.base) fail($sformatf("piece %0d took a segment past its pause", index));
      want = segment.err || (at < segment.base + segment.length);
      rest = segment;
      if (!segment.err) begin
        rest.addr = segment.addr + longint'(at - segment.base);
        rest.length = segment.base + segment.length - at;
      end
      rest.base = at;
    end
    if (rest_valid != want) begin
      fail($sformatf("piece %0d paused at byte %0d with rest valid %0d, expected %0d", index, at,
                     rest_valid, want));
    end else if (want) begin
      rests_checked++;
      if (rest_seg.err != rest.err || rest_seg.last != rest.last ||
          (!rest.err && (int'(rest_seg.length) != rest.length || rest_seg.bucket != rest.bucket ||
                         (!rest.bucket && longint'(rest_seg.addr) != rest.addr))))
        fail($sformatf("piece %0d rest at %0h of %0d bytes, last %0d err %0d, expected %0h of %0d, last %0d err %0d",
                       index, rest_seg.addr, rest_seg.length, rest_seg.last, rest_seg.err,
                       rest.addr, rest.length, rest.last, rest.err));
      ring[index].push_front(rest);
    end
    held.delete(index);
  endfunction

  // Host port: take bursts and lines at random, and match every line to its burst
  always @(negedge clk) begin
    line_ready = rst_n && ($urandom_range(1, 100) <= line_ready_pct);
    burst_ready = rst_n && ($urandom_range(1, 100) <= burst_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (burst_valid && burst_ready) bursts_seen.push_back(burst);
      if (line_valid && line_ready) begin
        lines_seen.push_back(line);
        if (timing) time_line();
      end
      match_bursts();
    end
  end

  // Note the cycle of each line of a timed piece, and every gap between its lines
  function automatic void time_line();
    if (timed_start < 0) timed_start = cycle;
    timed_stop = cycle;
    timed_lines++;
    if (piece_lines != 0) timed_gaps += cycle - piece_last - 1;
    piece_last = cycle;
    piece_lines++;
    if (piece_lines == PageBytes / 64) begin
      piece_lines = 0;
      timed_pieces++;
    end
  endfunction

  function automatic void match_bursts();
    while (bursts_seen.size() != 0) begin
      dmov_burst_t head = bursts_seen[0];
      int count = head.has_burst ? int'(head.len) + 1 : 0;
      if (lines_seen.size() < count) break;
      void'(bursts_seen.pop_front());
      if (count > BurstMax) fail($sformatf("burst of %0d lines", count));
      if (head.has_burst && (((head.addr % PageBytes) & ~64'd63) + 64 * count > PageBytes))
        fail($sformatf("burst at %0h of %0d lines crosses a page", head.addr, count));
      for (int i = 0; i < count; i++) begin
        dmov_hline_t got = lines_seen.pop_front();
        longint unsigned addr = (longint'(head.addr) & ~64'd63) + 64 * i;
        write_t want;
        if (expected.size() == 0 || expected[0].marker) begin
          fail($sformatf("line at %0h strobes %016h not expected", addr, got.strb));
          continue;
        end
        want = expected.pop_front();
        lines_checked++;
        if (i == 0 && (got.strb & ((64'd1 << (head.addr % 64)) - 1)) != '0)
          fail($sformatf("burst at %0h has strobes below its address", head.addr));
        if (addr != want.line || int'(head.slot) != want.slot || got.strb != want.strb) begin
          fail($sformatf("line at %0h slot %0d strobes %016h, expected %0h slot %0d strobes %016h",
                         addr, head.slot, got.strb, want.line, want.slot, want.strb));
        end else begin
          for (int b = 0; b < 64; b++) begin
            if (want.strb[b] && got.data[b*8+:8] != want.data[b*8+:8]) begin
              fail($sformatf("line at %0h byte %0d is %02h, expected %02h", addr, b,
                             got.data[b*8+:8], want.data[b*8+:8]));
              break;
            end
          end
        end
      end
      if (head.piece_end) begin
        if (expected.size() == 0 || !expected[0].marker) begin
          fail($sformatf("piece end of slot %0d before its lines", head.slot));
        end else begin
          write_t want = expected.pop_front();
          if (int'(head.slot) != want.slot)
            fail($sformatf("piece end of slot %0d, expected %0d", head.slot, want.slot));
        end
      end
    end
  endfunction

  // Run what is queued, then check that every write, marker, turn and segment was used
  task automatic drain(string name);
    int start = cycle;
    int limit = 200000;
    while ((chunks.size() != 0 || expected.size() != 0 || ended_turns < turns.size() ||
            bursts_seen.size() != 0) && cycle - start < limit)
      @(posedge clk);
    repeat (20) @(posedge clk);
    if (cycle - start >= limit) fail($sformatf("%s: no end after %0d cycles", name, limit));
    if (expected.size() != 0) fail($sformatf("%s: %0d writes never seen", name, expected.size()));
    if (lines_seen.size() != 0) fail($sformatf("%s: %0d lines without a burst", name, lines_seen.size()));
    foreach (ring[index]) begin
      if (ring[index].size() != 0) begin
        fail($sformatf("%s: piece %0d left %0d segments in the ring", name, index, ring[index].size()));
        ring[index].delete();
      end
    end
    if (seg_turn != turns.size()) fail($sformatf("%s: ring at turn %0d of %0d", name, seg_turn, turns.size()));
    $display("[%0d] %s: %0d turns, %0d lines and %0d rests checked so far, %0d errors", cycle, name,
             turns.size(), lines_checked, rests_checked, errors);
  endtask

  // Pieces one after the other, each in one turn
  task automatic run_pieces(int count, int max_bytes, int max_length, int chunk_bytes,
                            int bucket_pct, int drop_pct, int err_pct, int extra_pct);
    for (int i = 0; i < count; i++) begin
      int index = add_piece($urandom_range(1, max_bytes), max_length, bucket_pct, drop_pct, err_pct,
                            extra_pct);
      add_turn(index, 0, pieces[index].bytes, 1'b0, 1'b1, chunk_bytes);
    end
  endtask

  // Pieces of three tenants, paused at random and taken in turns by tenant
  task automatic run_turns(int count, int max_bytes, int max_length, int max_pauses, int drop_pct,
                           int err_pct);
    int order[3][$];
    int cuts[3][$];
    int place[3];
    int made = 0;
    for (int tenant = 0; tenant < 3; tenant++) place[tenant] = 0;
    while (made < count || order[0].size() != 0 || order[1].size() != 0 || order[2].size() != 0) begin
      int tenant = $urandom_range(0, 2);
      if (order[tenant].size() == 0) begin
        int cut_list[$];
        if (made >= count) continue;
        order[tenant].push_back(add_piece($urandom_range(2, max_bytes), max_length, 10, drop_pct,
                                          err_pct, 10));
        split_piece(order[tenant][0], $urandom_range(0, max_pauses), cut_list);
        cuts[tenant] = cut_list;
        place[tenant] = 0;
        made++;
      end
      begin
        int index = order[tenant][0];
        int stop = cuts[tenant].pop_front();
        add_turn(index, place[tenant], stop, cuts[tenant].size() != 0, place[tenant] == 0, 0);
        place[tenant] = stop;
        if (cuts[tenant].size() == 0) void'(order[tenant].pop_front());
      end
    end
  endtask

  initial begin
    in_valid = 1'b0;
    seg_valid = 1'b0;
    line_ready = 1'b0;
    burst_ready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    $display("[%0d] 4 KiB pieces in Data Blocks of 512 bytes, all ready", cycle);
    timing = 1'b1;
    for (int i = 0; i < 32; i++) add_turn(add_block_piece(512, 0), 0, PageBytes, 1'b0, 1'b1, 64);
    drain("512-byte Data Blocks");
    timing = 1'b0;
    $display("[%0d] %0d pieces, %0d lines in %0d cycles, %0d gaps inside a piece", cycle,
             timed_pieces, timed_lines, timed_stop - timed_start + 1, timed_gaps);
    if (timed_pieces != 32) fail($sformatf("%0d timed pieces, expected 32", timed_pieces));
    if (timed_gaps != 0) fail($sformatf("%0d cycles without a line inside a piece", timed_gaps));

    $display("[%0d] Data Blocks of 512 bytes at page offset 820h, and chunks of 8 bytes", cycle);
    for (int i = 0; i < 8; i++) add_turn(add_block_piece(512, 'h820), 0, PageBytes, 1'b0, 1'b1, 64);
    for (int i = 0; i < 8; i++) add_turn(add_block_piece(512, 0), 0, PageBytes, 1'b0, 1'b1, 8);
    drain("offset Data Blocks");

    $display("[%0d] random segments and chunks, all ready", cycle);
    run_pieces(150, 3000, 600, 0, 0, 0, 0, 0);
    drain("random segments");

    $display("[%0d] short segments with stalls on every side", cycle);
    chunk_gap_pct = 30;
    seg_gap_pct = 30;
    line_ready_pct = 60;
    burst_ready_pct = 70;
    run_pieces(200, 600, 40, 0, 0, 0, 0, 0);
    drain("short segments");

    $display("[%0d] bit buckets, drops, failed segments and answers past the stream", cycle);
    run_pieces(300, 1500, 300, 0, 20, 20, 20, 30);
    drain("buckets, drops and failures");

    $display("[%0d] turns of three tenants with pauses", cycle);
    chunk_gap_pct = 10;
    seg_gap_pct = 10;
    line_ready_pct = 80;
    burst_ready_pct = 80;
    run_turns(300, 3000, 500, 4, 0, 0);
    drain("paused turns");

    $display("[%0d] paused turns with drops and failed segments, all ready", cycle);
    chunk_gap_pct = 0;
    seg_gap_pct = 0;
    line_ready_pct = 100;
    burst_ready_pct = 100;
    run_turns(300, 2000, 200, 4, 20, 20);
    drain("paused turns with failures");

    $display("[%0d] %0d pauses met a segment on offer", cycle, pause_offers);
    if (pause_offers == 0) fail("no pause met a segment on offer");
    $display("[%0d] host write builder test: %0d errors", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(2_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
