// Admission window smaller than one piece

  localparam int unsigned WindowSmallBytes = 8192;

  // Window that the media port watch holds pieces to, 0 when off
  longint unsigned window_watch_bytes;
  int window_watch_ns;
  int window_requests;

  // Read and write requests of the watched namespace that have no response yet
  longint unsigned window_open_bytes[int];
  longint unsigned window_open_lba[int];
  int window_open_op[int];

  // Check each media read or write of the watched namespace against the pieces still open
  // A piece is finished no earlier than its media response, so a request sent while an open
  // request and the new one do not fit the window belongs to a piece admitted too early. The
  // watch is forked by its test rather than kept in an always block, because a new static
  // process would draw the seeds of the processes declared after it and change every test.
  task automatic window_watch();
    /*verilator no_inline_task*/
    forever begin
      @(posedge clk);
      if (!rst_n || window_watch_bytes == 0) continue;
      if (med_rsp_valid && med_rsp_ready && window_open_bytes.exists(med_rsp_tag)) begin
        window_open_bytes.delete(med_rsp_tag);
        window_open_lba.delete(med_rsp_tag);
        window_open_op.delete(med_rsp_tag);
      end
      if (med_req_valid && med_req_ready && med_req_ns == 5'(window_watch_ns) &&
          med_req_op inside {4'(MediaRead), 4'(MediaWrite)}) begin
        longint unsigned bytes = longint'(env.namespaces[window_watch_ns].block_bytes()) *
            (longint'(med_req_nlb) + 1);
        longint unsigned open = 0;
        string kind = (med_req_op == 4'(MediaRead)) ? "read" : "write";
        foreach (window_open_bytes[tag]) open += window_open_bytes[tag];
        window_requests++;
        env.note($sformatf("media %s of LBA %0d, %0d bytes, with %0d bytes of earlier pieces open", kind,
                           med_req_slba, bytes, open));
        if (open != 0 && open + bytes > window_watch_bytes)
          foreach (window_open_bytes[tag]) begin
            env.fail($sformatf("media %s of LBA %0d (%0d bytes) sent while the %s of LBA %0d (%0d bytes) has no response, past ADMIT_WINDOW %0d",
                               kind, med_req_slba, bytes, window_open_op[tag] == MediaRead ? "read" : "write",
                               window_open_lba[tag], window_open_bytes[tag], window_watch_bytes));
            break;
          end
        window_open_bytes[med_req_tag] = bytes;
        window_open_lba[med_req_tag] = med_req_slba;
        window_open_op[med_req_tag] = med_req_op;
      end
    end
  endtask

  // One-piece 16 KiB commands in one doorbell on a window of 8 KiB
  task automatic test_admit_window(bit [7:0] opcode, int count);
    /*verilator no_inline_task*/
    fxn_tb_cmd commands[$];
    basic_setup();
    set_namespace(1, 1, 0, 0, 0, 4096);
    set_atomicity(1, 2, 0);
    env.preload_blocks(1, 0, 64);
    lite_write(FwAdmitWindow, WindowSmallBytes);
    lite_expect(FwAdmitWindow, WindowSmallBytes);
    repeat (8) @(posedge clk);

    env.note($sformatf("%0d %ss of 16 KiB, one piece each in its own granule, behind one doorbell, ADMIT_WINDOW %0d",
                       count, opcode == OpRead ? "Read" : "Write", WindowSmallBytes));
    window_watch_ns = 1;
    window_watch_bytes = WindowSmallBytes;
    fork
      window_watch();
    join_none
    for (int i = 0; i < count; i++) begin
      fxn_tb_cmd cmd = make_io(1, opcode, 2, 8 * i, 3);
      submit_expect(cmd, StSuccess, 0);
      commands.push_back(cmd);
    end
    ring_sq(1);
    wait_idle(20000);
    if (window_requests != count)
      env.fail($sformatf("%0d media requests seen on namespace 2, expected %0d", window_requests, count));

    env.note("the blocks read back one command at a time");
    window_watch_bytes = 0;
    foreach (commands[i]) begin
      fxn_tb_cmd cmd = make_io(1, OpRead, 2, commands[i].slba, 3);
      submit_expect(cmd, StSuccess);
      wait_idle();
    end
  endtask
