// Host read packing testbench

`timescale 1ns / 1ps

module tb_dmov_hpack;
  import fxn_pkg::*;

  localparam int VLINE_W = 13;
  localparam int SIDE_W = 8;
  localparam int NUM_ENTRY = 16;
  localparam int CREDITS = NUM_ENTRY - 1;
  localparam int NUM_VLINE = 1 << VLINE_W;

  // One host read: a segment's bytes at a host address
  typedef struct {
    int stream;
    int slot;
    int pos;
    int addr;
    int length;
    bit first;
    bit last;
    int beats;
    int next_beat;
    int credit;
  } read_t;

  // One stream of segments packed from a line base
  typedef struct {
    int vbase;
    int start;
    int stop;
    int segments;
    int error_at;
  } stream_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic in_valid;
  logic in_ready;
  logic [VLINE_W-1:0] in_vline;
  logic [HDATA_W-1:0] in_data;
  logic [5:0] in_shift;
  logic [5:0] in_lo;
  logic [5:0] in_hi;
  logic in_first;
  logic in_last;
  logic [SIDE_W-1:0] in_slot;
  logic close_valid;
  logic close_ready;
  logic [VLINE_W-1:0] close_vline;
  logic [5:0] close_hi;
  logic out_valid;
  logic out_ready;
  logic [VLINE_W-1:0] out_vline;
  logic [HDATA_W-1:0] out_data;
  logic [SIDE_W-1:0] out_slot;

  fxn_dmov_hpack #(
      .VLINE_W(VLINE_W),
      .SIDE_W(SIDE_W),
      .NUM_ENTRY(NUM_ENTRY)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_vline(in_vline),
      .in_data(in_data),
      .in_shift(in_shift),
      .in_lo(in_lo),
      .in_hi(in_hi),
      .in_first(in_first),
      .in_last(in_last),
      .in_slot(in_slot),
      .close_valid(close_valid),
      .close_ready(close_ready),
      .close_vline(close_vline),
      .close_hi(close_hi),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_vline(out_vline),
      .out_data(out_data),
      .out_slot(out_slot)
  );

  // Reference: packed bytes and owner slot of every stream line, by virtual line
  byte model_data[NUM_VLINE][64];
  bit model_byte[NUM_VLINE][64];
  int model_owner[NUM_VLINE];
  bit model_open[NUM_VLINE];
  byte host[int];

  stream_t streams[$];
  read_t flying[$];
  int closes[$][2];
  int errors = 0;
  int cycle = 0;
  int lines_expected = 0;
  int lines_seen = 0;
  int ready_pct = 100;
  int credit_used = 0;
  int gap_pct = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    if (errors <= 10) $display("ERROR: [%0d] %s", cycle, text);
  endtask

  // Host byte at an address, made up once
  function automatic byte host_byte(int addr);
    if (!host.exists(addr)) host[addr] = byte'($urandom());
    return host[addr];
  endfunction

  // Build the packed image of a stream and the reads that fill it
  function automatic void plan_stream(int index, int vbase, int segments, int max_length,
                                      bit with_error, ref int next_slot, ref read_t reads[$]);
    stream_t stream;
    int pos;
    stream.vbase = vbase;
    stream.segments = segments;
    stream.error_at = with_error ? $urandom_range(0, segments - 1) : -1;
    for (int k = 0; k < segments; k++) begin
      read_t rd;
      int length = (stream.error_at == k) ? 0 : $urandom_range(1, max_length);
      int addr = $urandom_range(0, 1 << 20);
      if ($urandom_range(0, 3) == 0) length = 8 * $urandom_range(1, 8);
      if ($urandom_range(0, 3) == 0) addr = addr & ~7;
      // Keep every segment inside one host page, as the walker cuts them
      if ((addr % 4096) + length > 4096) addr = addr - ((addr % 4096) + length - 4096);
      if (k == 0) begin
        pos = addr % 64;
        stream.start = pos;
      end
      rd.stream = index;
      rd.slot = next_slot;
      rd.pos = pos;
      rd.addr = addr;
      rd.length = length;
      rd.first = (k == 0);
      rd.last = (k == segments - 1) || (stream.error_at == k);
      rd.beats = ((addr % 64) + length + 63) / 64;
      rd.next_beat = 0;
      // A read that does not fill its lines alone takes credit for the lines it touches, up to 3
      rd.credit = 0;
      if (length != 0 && ((pos - addr) % 64 != 0 || (k != 0 && addr % 64 != 0) ||
                          (k != segments - 1 && (pos + length) % 64 != 0))) begin
        rd.credit = (pos + length - 1) / 64 - pos / 64 + 1;
        if (rd.credit > 3) rd.credit = 3;
      end
      next_slot = (next_slot + 1) % (1 << SIDE_W);
      // Record the bytes and the owner of every line the read starts
      for (int b = 0; b < length; b++) begin
        int p = pos + b;
        int line = (vbase + p / 64) % NUM_VLINE;
        model_data[line][p%64] = host_byte(addr + b);
        model_byte[line][p%64] = 1'b1;
        if (p % 64 == 0 || (k == 0 && b == 0)) begin
          model_owner[line] = rd.slot;
          model_open[line] = 1'b1;
          lines_expected++;
        end
      end
      pos += length;
      reads.push_back(rd);
      if (stream.error_at == k) break;
    end
    stream.stop = pos;
    streams.push_back(stream);
  endfunction

  // Drive beats of the reads in flight in random order, within the packing credit
  task automatic run_streams(int count, int max_segments, int max_length, int error_pct);
    read_t pending[$];
    int next_slot = 0;
    int vbase = $urandom_range(0, NUM_VLINE - 1);
    int planned = 0;
    while (planned < count || pending.size() != 0 || flying.size() != 0) begin
      @(posedge clk);
      // Plan the next stream once the last one is issued
      if (pending.size() == 0 && planned < count) begin
        read_t reads[$];
        plan_stream(streams.size(), vbase, $urandom_range(1, max_segments), max_length,
                    ($urandom_range(1, 100) <= error_pct), next_slot, reads);
        foreach (reads[r]) pending.push_back(reads[r]);
        vbase = (vbase + streams[$].stop / 64 + 2) % NUM_VLINE;
        planned++;
      end
      // Issue reads in stream order, and nothing past a close until it is taken
      while (pending.size() != 0 && closes.size() == 0 &&
             credit_used + pending[0].credit <= CREDITS) begin
        read_t rd = pending.pop_front();
        credit_used += rd.credit;
        if (rd.length == 0) begin
          stream_t stream = streams[rd.stream];
          if (!rd.first && rd.pos % 64 != 0) closes.push_back('{(stream.vbase + rd.pos / 64) % NUM_VLINE,
                                                    rd.pos % 64 - 1});
        end else begin
          flying.push_back(rd);
        end
      end
    end
    wait (closes.size() == 0);
    repeat (200) @(posedge clk);
  endtask

  // Beat source
  int pick = -1;
  always @(posedge clk) begin
    if (rst_n) begin
      if (in_valid && in_ready) begin
        flying[pick].next_beat++;
        if (flying[pick].next_beat == flying[pick].beats) begin
          credit_used -= flying[pick].credit;
          flying.delete(pick);
        end
        pick = -1;
      end
      if (!in_valid || in_ready) begin
        in_valid <= 1'b0;
        if (flying.size() != 0 && $urandom_range(1, 100) > gap_pct) begin
          read_t rd;
          int k;
          int shift;
          pick = $urandom_range(0, flying.size() - 1);
          rd = flying[pick];
          k = rd.next_beat;
          shift = ((rd.pos - rd.addr % 64) % 64 + 64) % 64;
          in_valid <= 1'b1;
          in_vline <= VLINE_W'(streams[rd.stream].vbase + (rd.pos - rd.addr % 64 + 64) / 64 - 1 + k);
          for (int b = 0; b < 64; b++) in_data[b*8+:8] <= host_byte(rd.addr - rd.addr % 64 + 64 * k + b);
          in_shift <= 6'(shift);
          in_lo <= (k == 0) ? 6'(rd.addr % 64) : 6'd0;
          in_hi <= (k == rd.beats - 1) ? 6'((rd.addr % 64 + rd.length - 1) % 64) : 6'd63;
          in_first <= rd.first && (k == 0);
          in_last <= rd.last && (k == rd.beats - 1);
          in_slot <= SIDE_W'(rd.slot);
        end
      end
    end
  end

  // Close source, offered from the falling edge
  always @(posedge clk) begin
    if (close_valid && close_ready) void'(closes.pop_front());
  end

  always @(negedge clk) begin
    close_valid = rst_n && (closes.size() != 0);
    if (close_valid) begin
      close_vline = VLINE_W'(closes[0][0]);
      close_hi = 6'(closes[0][1]);
    end
  end

  // Line checker
  always @(posedge clk) begin
    if (rst_n) begin
      out_ready <= ($urandom_range(1, 100) <= ready_pct);
      if (out_valid && out_ready) begin
        automatic int line = int'(out_vline);
        lines_seen++;
        if (!model_open[line]) begin
          fail($sformatf("line %0d sent but not open", line));
        end else begin
          model_open[line] = 1'b0;
          if (int'(out_slot) != model_owner[line]) begin
            fail($sformatf("line %0d owned by slot %0d, expected %0d", line, out_slot,
                           model_owner[line]));
          end
          for (int b = 0; b < 64; b++) begin
            if (model_byte[line][b] && out_data[b*8+:8] != model_data[line][b]) begin
              fail($sformatf("line %0d byte %0d is %02h, expected %02h", line, b,
                             out_data[b*8+:8], model_data[line][b]));
              break;
            end
          end
          for (int b = 0; b < 64; b++) model_byte[line][b] = 1'b0;
        end
      end
    end
  end

  // Check that every line went out
  task automatic check_drained(string name);
    int open = 0;
    for (int line = 0; line < NUM_VLINE; line++) begin
      if (model_open[line]) open++;
    end
    if (open != 0) fail($sformatf("%s: %0d lines never sent", name, open));
    $display("[%0d] %s: %0d lines expected, %0d sent so far", cycle, name, lines_expected,
             lines_seen);
  endtask

  initial begin
    in_valid = 1'b0;
    close_valid = 1'b0;
    out_ready = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("[%0d] segments of up to 4 KiB at any address", cycle);
    run_streams(40, 8, 4096, 0);
    check_drained("large segments");

    $display("[%0d] 8-byte and short segments at scattered addresses", cycle);
    run_streams(200, 24, 24, 0);
    check_drained("short segments");

    $display("[%0d] mixed sizes with stalls on both sides", cycle);
    ready_pct = 60;
    gap_pct = 30;
    run_streams(200, 12, 300, 0);
    check_drained("mixed segments");

    $display("[%0d] streams cut short by an error segment", cycle);
    run_streams(200, 10, 100, 50);
    check_drained("error closes");
    ready_pct = 100;
    gap_pct = 0;

    $display("[%0d] packing test: %0d errors", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("ERROR: packing test did not finish");
    $finish;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
