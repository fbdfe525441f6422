// Data mover line buffer testbench

`timescale 1ns / 1ps

module tb_dmov_buf;
  import fxn_pkg::*;

  localparam int LINES = 256;
  localparam int LINE_AW = $clog2(LINES);
  localparam int SIDE_W = 8;
  localparam int NUM_BANK = 16;
  localparam int STALL_LIMIT = 32;

  typedef struct {
    int line;
    logic [HDATA_W-1:0] data;
    logic [META_W-1:0] meta;
    logic [SIDE_W-1:0] side;
  } write_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic [1:0] wr_valid;
  logic [1:0] wr_ready;
  logic [1:0][LINE_AW-1:0] wr_line;
  logic [1:0][HDATA_W-1:0] wr_data;
  logic [1:0][META_W-1:0] wr_meta;
  logic [1:0][SIDE_W-1:0] wr_side;
  logic [1:0] commit_valid;
  logic [1:0][LINE_AW-1:0] commit_line;
  logic [1:0][SIDE_W-1:0] commit_side;
  logic [1:0] rd_valid;
  logic [1:0] rd_ready;
  logic [1:0][LINE_AW-1:0] rd_line;
  logic [1:0] rd_data_valid;
  logic [1:0] rd_data_ready;
  logic [1:0][HDATA_W-1:0] rd_data;
  logic [1:0][META_W-1:0] rd_meta;

  fxn_dmov_buf #(
      .LINES (LINES),
      .SIDE_W(SIDE_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_line(wr_line),
      .wr_data(wr_data),
      .wr_meta(wr_meta),
      .wr_side(wr_side),
      .commit_valid(commit_valid),
      .commit_line(commit_line),
      .commit_side(commit_side),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_line(rd_line),
      .rd_data_valid(rd_data_valid),
      .rd_data_ready(rd_data_ready),
      .rd_data(rd_data),
      .rd_meta(rd_meta)
  );

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Reference memory, written when a line commits
  logic [HDATA_W-1:0] model_data[LINES];
  logic [META_W-1:0] model_meta[LINES];

  // Port queues: 0 and 1 are the write ports, 2 and 3 the read ports
  write_t write_queue[2][$];
  write_t write_sent[2][$];
  int read_queue[2][$];
  int read_sent[2][$];
  int valid_pct = 100;
  int ready_pct = 100;
  bit check_stall = 1'b0;
  int stall[4];
  int stall_worst[4];
  int done[4];

  function automatic bit port_busy(input int port);
    if (port < 2) return write_queue[port].size() != 0 || write_sent[port].size() != 0;
    return read_queue[port-2].size() != 0 || read_sent[port-2].size() != 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= '0;
      rd_valid <= '0;
      rd_data_ready <= '0;
    end else begin
      bit [3:0] progress;
      progress = '0;

      // Retire commits and read data
      for (int p = 0; p < 2; p++) begin
        if (commit_valid[p]) begin
          if (write_sent[p].size() == 0) begin
            fail($sformatf("write port %0d commits line %0d with nothing sent", p, commit_line[p]));
          end else begin
            write_t item;
            item = write_sent[p].pop_front();
            if (int'(commit_line[p]) != item.line || commit_side[p] != item.side) begin
              fail($sformatf(
                   "write port %0d commits line %0d side %0d, expected line %0d side %0d",
                   p,
                   commit_line[p],
                   commit_side[p],
                   item.line,
                   item.side
                   ));
            end
            model_data[item.line] = item.data;
            model_meta[item.line] = item.meta;
          end
          progress[p] = 1'b1;
          done[p]++;
        end
        if (rd_data_valid[p] && rd_data_ready[p]) begin
          if (read_sent[p].size() == 0) begin
            fail($sformatf("read port %0d returns data with no read open", p));
          end else begin
            int line;
            line = read_sent[p].pop_front();
            if (rd_data[p] !== model_data[line] || rd_meta[p] !== model_meta[line]) begin
              fail($sformatf("read port %0d line %0d data mismatch", p, line));
            end
          end
          progress[2+p] = 1'b1;
          done[2+p]++;
        end
      end

      // Take accepted requests off the queues
      for (int p = 0; p < 2; p++) begin
        if (wr_valid[p] && wr_ready[p]) begin
          write_sent[p].push_back(write_queue[p].pop_front());
        end
        if (rd_valid[p] && rd_ready[p]) begin
          read_sent[p].push_back(read_queue[p].pop_front());
        end
      end

      // Offer the next request, holding an offer until it is taken
      for (int p = 0; p < 2; p++) begin
        if (!(wr_valid[p] && !wr_ready[p])) begin
          if (write_queue[p].size() != 0 && $urandom_range(1, 100) <= valid_pct) begin
            wr_valid[p] <= 1'b1;
            wr_line[p]  <= LINE_AW'(write_queue[p][0].line);
            wr_data[p]  <= write_queue[p][0].data;
            wr_meta[p]  <= write_queue[p][0].meta;
            wr_side[p]  <= write_queue[p][0].side;
          end else begin
            wr_valid[p] <= 1'b0;
          end
        end
        if (!(rd_valid[p] && !rd_ready[p])) begin
          if (read_queue[p].size() != 0 && $urandom_range(1, 100) <= valid_pct) begin
            rd_valid[p] <= 1'b1;
            rd_line[p]  <= LINE_AW'(read_queue[p][0]);
          end else begin
            rd_valid[p] <= 1'b0;
          end
        end
        rd_data_ready[p] <= ($urandom_range(1, 100) <= ready_pct);
      end

      // Count cycles without progress on a port that has work
      for (int p = 0; p < 4; p++) begin
        if (progress[p] || !port_busy(p)) begin
          stall[p] = 0;
        end else begin
          stall[p]++;
        end
        if (check_stall && stall[p] > stall_worst[p]) begin
          stall_worst[p] = stall[p];
          if (stall[p] == STALL_LIMIT) begin
            fail($sformatf("port %0d made no progress for %0d cycles", p, STALL_LIMIT));
          end
        end
      end
    end
  end

  function automatic write_t make_write(input int line);
    write_t item;
    item.line = line;
    for (int k = 0; k < HDATA_W / 32; k++) begin
      item.data[32*k+:32] = $urandom();
    end
    item.meta = {$urandom(), $urandom()};
    item.side = SIDE_W'($urandom());
    return item;
  endfunction

  function automatic bit all_idle();
    for (int p = 0; p < 4; p++) begin
      if (port_busy(p)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_idle(input string phase, input int limit);
    int waited;
    waited = 0;
    while (!all_idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_idle()) begin
      fail($sformatf("%s: ports still busy after %0d cycles", phase, limit));
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic read_back(input string phase);
    for (int line = 0; line < LINES; line++) begin
      read_queue[line%2].push_back(line);
    end
    wait_idle(phase, 4000);
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    // Fill every line from both write ports and read it all back
    $display("[%0d] fill: %0d lines, random valid and ready", cycle, LINES);
    valid_pct = 70;
    ready_pct = 60;
    for (int line = 0; line < LINES; line++) begin
      write_queue[line/(LINES/2)].push_back(make_write(line));
    end
    wait_idle("fill", 4000);
    read_back("fill read back");
    $display("[%0d] fill done, %0d lines read back", cycle, done[2] + done[3]);

    // Aim every port at bank 0 with valid and ready always high. The write ports rewrite their
    // own lines and the read ports read lines nobody writes, so the model stays exact.
    $display("[%0d] bank 0 shared by all four ports", cycle);
    valid_pct = 100;
    ready_pct = 100;
    done = '{default: 0};
    stall_worst = '{default: 0};
    check_stall = 1'b1;
    for (int i = 0; i < 200; i++) begin
      write_queue[0].push_back(make_write(NUM_BANK * (i % 4)));
      write_queue[1].push_back(make_write(NUM_BANK * (4 + i % 4)));
      read_queue[0].push_back(NUM_BANK * (8 + i % 4));
      read_queue[1].push_back(NUM_BANK * (12 + i % 4));
    end
    wait_idle("bank 0", 4000);
    check_stall = 1'b0;
    $display(
        "[%0d] ports finished %0d, %0d, %0d and %0d accesses, longest waits %0d, %0d, %0d, %0d",
        cycle, done[0], done[1], done[2], done[3], stall_worst[0], stall_worst[1], stall_worst[2],
        stall_worst[3]);
    for (int p = 0; p < 4; p++) begin
      if (done[p] != 200) begin
        fail($sformatf("port %0d finished %0d of 200 accesses", p, done[p]));
      end
    end

    // Check the rewritten lines
    valid_pct = 70;
    ready_pct = 60;
    read_back("final read back");

    $display("[%0d] buffer test: %0d errors", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #200000;
    $error("buffer test: timeout");
    $display("TEST FAILED (timeout)");
    $finish;
  end

  // Cycle watchdog
  fxn_tb_watchdog #(
      .DefaultLimit(10_000_000)
  ) watchdog (
      .clk(clk)
  );

endmodule
