// SGL walk context

module fxn_walk_sgl_ctx
  import fxn_pkg::*;
#(
    parameter type REQ_T = logic,
    parameter type CURSOR_T = logic,
    parameter type SEG_T = seg_t,
    localparam int unsigned PAGE_LINE_W = $clog2(HOST_PAGE_BYTES / 64)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Request, new or of the list held, and the next request of the list held
    input  logic                      start,
    input  logic                      start_own,
    input  logic                      queue,
    input  REQ_T                      start_req,
    output logic                      busy,
    output logic                      next_full,
    // Cursor table
    output logic                      cursor_read_req,
    input  logic                      cursor_read_grant,
    input  logic                      cursor_hit,
    input  CURSOR_T                   cursor_read_data,
    output logic                      cursor_write_req,
    input  logic                      cursor_write_grant,
    output logic                      cursor_write_keep,
    output CURSOR_T                   cursor_write_data,
    // Descriptor reads, whose beats go to the line store
    output logic                      ar_req,
    input  logic                      ar_grant,
    output addr_t                     ar_addr,
    output logic    [PAGE_LINE_W-1:0] ar_len,
    input  logic                      beat_valid,
    output logic    [PAGE_LINE_W-1:0] beat_line,
    input  logic                      beat_written,
    // Line store reads into the view
    output logic                      view_req,
    output logic    [PAGE_LINE_W-1:0] view_line,
    input  logic                      view_grant,
    input  logic    [    HDATA_W-1:0] store_data,
    input  logic                      store_err,
    // Segments in walk order
    output logic                      seg_valid,
    input  logic                      seg_ready,
    output SEG_T                      seg
);

  localparam int unsigned DESC_W = 128;
  localparam int unsigned LINE_HI_W = ADDR_W - 6;
  localparam int unsigned PAGE_OFF_W = 12;
  localparam int unsigned PAGE_LINES = HOST_PAGE_BYTES / 64;
  localparam int unsigned COUNT_W = PAGE_LINE_W + 1;
  localparam int unsigned RETAKE_LINES = 4;
  localparam int unsigned CUT_W = SEG_LEN_W;
  localparam logic [1:0] LEVEL_FIRST = 2'd0;
  localparam logic [1:0] LEVEL_MIDDLE = 2'd1;
  localparam logic [1:0] LEVEL_LAST = 2'd2;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CURSOR,
    ST_RESUME,
    ST_RUN,
    ST_FETCH,
    ST_WAIT,
    ST_EARLY,
    ST_ERROR,
    ST_WRITE
  } state_e;

  typedef logic [LINE_HI_W-1:0] line_t;

  // Next request of the list held, whose command fields are those of the current one
  typedef struct packed {
    tag_t   tag;
    bytes_t offset;
    bytes_t length;
  } next_t;

  state_e state;
  REQ_T req;
  logic next_valid;
  next_t next_req;
  logic go_on;
  logic from_cursor;
  CURSOR_T cur;
  bytes_t to_start;
  bytes_t to_end;
  logic keep;
  status_t error_status;

  // Window: the lines the walk reads, taken from a burst once every beat is in the store
  logic window_ok;
  line_t window_first;
  logic [COUNT_W-1:0] window_count;
  logic retake;
  logic window_taken;
  logic empty_window;

  // Burst: the last read, in flight or in the store, and wanted until the walk takes it
  logic burst_busy;
  logic burst_live;
  logic burst_short;
  line_t burst_first;
  logic [COUNT_W-1:0] burst_count;
  logic [COUNT_W-1:0] beat_count;
  logic burst_done;
  logic burst_in;
  logic burst_hit;

  // View: two lines, each in the register picked by its address bit 0
  logic [1:0] view_ok;
  line_t view_addr[2];
  logic [HDATA_W-1:0] view_data[2];
  logic [1:0] view_bad;
  logic view_wait;
  logic view_slot;

  line_t here_line;
  line_t after_line;
  logic here_slot;
  logic after_slot;
  logic straddle;
  logic hold_here;
  logic hold_after;
  logic store_here;
  logic store_after;
  line_t wanted_line;
  logic need_fetch;

  // Descriptor at the cursor
  logic [DESC_W-1:0] raw;
  addr_t desc_addr;
  logic [31:0] desc_len;
  logic [3:0] desc_type;
  logic [3:0] desc_sub;
  logic desc_here;
  logic desc_last;
  logic desc_pointer;
  logic load_bad;
  status_t load_status;

  assign here_line = cur.next_addr[ADDR_W-1:6];
  assign after_line = here_line + 1'b1;
  assign here_slot = here_line[0];
  assign after_slot = ~here_line[0];
  assign straddle = !cur.in_sqe && (cur.next_addr[5:3] == 3'b111);
  assign hold_here = view_ok[here_slot] && (view_addr[here_slot] == here_line);
  assign hold_after = view_ok[after_slot] && (view_addr[after_slot] == after_line);
  assign store_here = window_ok && (line_t'(here_line - window_first) < line_t'(window_count));
  assign store_after = window_ok && (line_t'(after_line - window_first) < line_t'(window_count));

  // Fill the view from the window, the line of the next descriptor first
  assign wanted_line = hold_here ? after_line : here_line;
  assign view_req = (state == ST_RUN) && !cur.in_sqe && !view_wait &&
      ((!hold_here && store_here) || (hold_here && !hold_after && store_after));
  assign view_line = wanted_line[PAGE_LINE_W-1:0];

  // Read a burst for a line that neither the view nor the window holds, unless the burst asked
  // for early holds it
  assign need_fetch = !cur.in_sqe && !view_wait &&
      ((!hold_here && !store_here) || (hold_here && straddle && !hold_after && !store_after));
  assign burst_hit = burst_live && (line_t'(wanted_line - burst_first) < line_t'(burst_count));

  // Take a burst's lines once the last beat is written, since a store read in the cycle of
  // that write would return the entry's old word
  assign burst_done = burst_busy && beat_written && (beat_count == burst_count);
  assign burst_in = burst_live && (!burst_busy || burst_done);

  logic [HDATA_W+63:0] pair;
  assign pair = {view_data[after_slot][63:0], view_data[here_slot]};

  always_comb begin
    if (cur.in_sqe) begin
      raw = {req.sgl1_id, 24'b0, req.sgl1_len, req.sgl1_addr};
    end else begin
      raw = pair[cur.next_addr[5:3]*64+:DESC_W];
    end
  end
  assign desc_addr = raw[ADDR_W-1:0];
  assign desc_len = raw[95:64];
  assign desc_type = raw[127:124];
  assign desc_sub = raw[123:120];
  assign desc_here = cur.in_sqe || (hold_here && (!straddle || hold_after));
  assign desc_last = (cur.seg_left == 28'd1);
  assign desc_pointer = (desc_type == SGL_TYPE_SEGMENT) || (desc_type == SGL_TYPE_LAST);

  // Check the descriptor in the specified order. A descriptor that crosses a page takes the error
  // bit of its lower line from the view, because the next page's burst has rewritten the store's.
  always_comb begin
    load_bad = 1'b1;
    load_status = make_status(SCT_GENERIC, SC_INVALID_SGL_SEG, 1'b1);
    if (!cur.in_sqe && (view_bad[here_slot] || (straddle && view_bad[after_slot]))) begin
      load_status = make_status(SCT_GENERIC, SC_DATA_XFER_ERROR, 1'b0);
    end else if (desc_type > SGL_TYPE_LAST || desc_sub > SGL_SUBTYPE_OFFSET) begin
      load_status = make_status(SCT_GENERIC, SC_SGL_TYPE, 1'b1);
    end else if (desc_sub == SGL_SUBTYPE_OFFSET) begin
      load_status = make_status(SCT_GENERIC, SC_SGL_OFFSET, 1'b1);
    end else if (desc_type == SGL_TYPE_BUCKET && !req.bucket_ok) begin
      load_status = make_status(SCT_GENERIC, SC_SGL_TYPE, 1'b1);
    end else if (desc_pointer && !desc_last) begin
      load_status = make_status(SCT_GENERIC, SC_INVALID_SGL_NUM, 1'b1);
    end else if (desc_pointer && cur.level == LEVEL_LAST) begin
      load_bad = 1'b1;
    end else if (desc_pointer && (desc_len == '0 || desc_len[3:0] != '0 || desc_addr[2:0] != '0)) begin
      load_bad = 1'b1;
    end else if (!desc_pointer && desc_last && cur.level == LEVEL_MIDDLE) begin
      load_bad = 1'b1;
    end else begin
      load_bad = 1'b0;
    end
  end

  // Size the next cut of the current descriptor
  logic skipping;
  logic is_bucket;
  bytes_t limit;
  bytes_t fit;
  logic [PAGE_OFF_W:0] page_room;
  bytes_t chunk;
  logic chunk_last;
  logic chunk_all;

  assign skipping = (to_start != '0);
  assign is_bucket = (cur.desc_type == SGL_TYPE_BUCKET);
  assign limit = skipping ? to_start : to_end;
  assign fit = (cur.desc_left < limit) ? cur.desc_left : limit;
  assign page_room = is_bucket ? (PAGE_OFF_W + 1)'(HOST_PAGE_BYTES) :
      (PAGE_OFF_W + 1)'(HOST_PAGE_BYTES) - (PAGE_OFF_W + 1)'(cur.desc_addr[PAGE_OFF_W-1:0]);

  always_comb begin
    chunk = fit;
    if (!skipping && fit > bytes_t'(page_room)) begin
      chunk = bytes_t'(page_room);
    end
  end

  assign chunk_last = !skipping && (chunk == to_end);

  // Drop the descriptor with the cut that uses it up, so that a Data Block takes two cycles
  assign chunk_all = (cur.desc_left <= limit) && (skipping || cur.desc_left <= bytes_t'(page_room));

  // Pick this cycle's step
  typedef enum logic [3:0] {
    STEP_NONE,
    STEP_DROP,
    STEP_CUT,
    STEP_END,
    STEP_LOAD,
    STEP_BAD,
    STEP_FETCH,
    STEP_TAKE,
    STEP_WAIT
  } step_e;

  step_e step;

  always_comb begin
    step = STEP_NONE;
    if (state == ST_RUN) begin
      if (cur.have_desc && cur.desc_left == '0) begin
        step = STEP_DROP;
      end else if (cur.have_desc) begin
        step = STEP_CUT;
      end else if (cur.seg_left == '0) begin
        step = STEP_END;
      end else if (desc_here && load_bad) begin
        step = STEP_BAD;
      end else if (desc_here) begin
        step = STEP_LOAD;
      end else if (need_fetch && burst_hit && burst_in) begin
        step = STEP_TAKE;
      end else if (need_fetch && burst_hit) begin
        step = STEP_WAIT;
      end else if (need_fetch) begin
        step = STEP_FETCH;
      end
    end
  end

  // Segment toward the answer queue
  always_comb begin
    seg = '0;
    seg.tag = req.tag;
    seg.sgl = 1'b1;
    if (state == ST_ERROR) begin
      seg.err = 1'b1;
      seg.last = 1'b1;
      seg.status = error_status;
    end else begin
      seg.addr   = is_bucket ? '0 : cur.desc_addr;
      seg.length = CUT_W'(chunk);
      seg.last   = chunk_last;
      seg.bucket = is_bucket;
    end
  end

  assign seg_valid = (state == ST_ERROR) || (step == STEP_CUT && !skipping);

  logic advance;
  assign advance = (step != STEP_CUT) || skipping || seg_ready;

  assign busy = (state != ST_IDLE);
  assign next_full = next_valid;
  assign cursor_read_req = (state == ST_CURSOR);
  assign cursor_write_req = (state == ST_WRITE);
  assign cursor_write_keep = keep;
  assign beat_line = burst_first[PAGE_LINE_W-1:0] + beat_count[PAGE_LINE_W-1:0];

  // Read to the segment's last line or the page's, whichever comes first, and at most four lines
  // in the first burst after a retake or restart
  line_t seg_last_line;
  line_t seg_lines;
  logic [PAGE_LINE_W-1:0] page_lines;
  logic [PAGE_LINE_W-1:0] fetch_len;

  assign seg_last_line = LINE_HI_W'((cur.next_addr + addr_t'({cur.seg_left, 4'b0}) - 1'b1) >> 6);
  assign seg_lines = seg_last_line - wanted_line;
  assign page_lines = PAGE_LINE_W'(PAGE_LINES - 1) - wanted_line[PAGE_LINE_W-1:0];

  // Cap a burst at the room given, the segment's end and, for a short one, four lines
  function automatic logic [PAGE_LINE_W-1:0] burst_len(input logic [PAGE_LINE_W-1:0] room,
                                                       input line_t seg_room, input logic short);
    logic [PAGE_LINE_W-1:0] length;
    length = room;
    if (seg_room < line_t'(room)) begin
      length = seg_room[PAGE_LINE_W-1:0];
    end
    if (short && length > PAGE_LINE_W'(RETAKE_LINES - 1)) begin
      length = PAGE_LINE_W'(RETAKE_LINES - 1);
    end
    return length;
  endfunction

  assign fetch_len = burst_len(page_lines, seg_lines, retake);

  // Ask for the next page at once when a burst taken ends at a page's last line and the segment
  // goes on. Stop before the window's first line, whose entries the walk still reads.
  line_t burst_last;
  logic early_fits;
  line_t early_line;
  line_t early_seg;
  logic [PAGE_LINE_W-1:0] early_len;

  assign burst_last = burst_first + line_t'(burst_count) - 1'b1;
  assign early_fits = (burst_last[PAGE_LINE_W-1:0] == '1) && (burst_last != seg_last_line) &&
      (burst_first[PAGE_LINE_W-1:0] != '0);
  assign early_line = window_first + line_t'(window_count);
  assign early_seg = seg_last_line - early_line;

  assign early_len = burst_len(window_first[PAGE_LINE_W-1:0] - 1'b1, early_seg, burst_short);

  // One read at a time, so a burst the walk needs waits for the beats of a dropped one
  line_t read_line;

  assign ar_req = (state == ST_FETCH && !burst_busy) || (state == ST_EARLY);
  assign read_line = (state == ST_EARLY) ? early_line : wanted_line;
  assign ar_addr = {read_line, 6'b0};
  assign ar_len = (state == ST_EARLY) ? early_len : fetch_len;

  always_comb begin
    cursor_write_data = cur;
    cursor_write_data.pos = req.offset + req.length;
  end

  // Restart point of a list
  CURSOR_T restart;

  always_comb begin
    restart = '0;
    restart.level = LEVEL_FIRST;
    restart.seg_left = 28'd1;
    restart.in_sqe = !req.is_meta;
    restart.next_addr = req.mptr;
  end

  // Take a request of the list held, from the next register or the input
  logic   ending;
  logic   take;
  tag_t   take_tag;
  bytes_t take_offset;
  bytes_t take_length;
  bytes_t end_pos;

  assign ending = (state == ST_WRITE) && cursor_write_grant;
  assign take = (state == ST_IDLE && start && start_own) || (ending && (next_valid || queue));
  assign take_tag = next_valid ? next_req.tag : start_req.tag;
  assign take_offset = next_valid ? next_req.offset : start_req.offset;
  assign take_length = next_valid ? next_req.length : start_req.length;
  assign end_pos = req.offset + req.length;

  assign window_taken = ((state == ST_WAIT) && burst_in) || (state == ST_RUN && step == STEP_TAKE);

  // Empty the window on a jump to a segment, a failed request, and any start other than going on
  assign empty_window = (state == ST_RESUME && (from_cursor || !go_on)) ||
      (state == ST_RUN && step == STEP_LOAD && desc_pointer) || (ending && !keep);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (ending && next_valid) begin
      next_valid <= 1'b0;
    end else if (queue && !ending) begin
      next_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (queue) begin
      next_req.tag <= start_req.tag;
      next_req.offset <= start_req.offset;
      next_req.length <= start_req.length;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (take) begin
            state <= ST_RESUME;
          end else if (start) begin
            state <= ST_CURSOR;
          end
        end
        ST_CURSOR: begin
          if (cursor_read_grant) begin
            state <= ST_RESUME;
          end
        end
        ST_RESUME: begin
          state <= ST_RUN;
        end
        ST_RUN: begin
          if (step == STEP_END || step == STEP_BAD) begin
            state <= ST_ERROR;
          end else if (step == STEP_FETCH) begin
            state <= ST_FETCH;
          end else if (step == STEP_WAIT) begin
            state <= ST_WAIT;
          end else if (step == STEP_CUT && chunk_last && seg_ready) begin
            state <= ST_WRITE;
          end
        end
        ST_FETCH: begin
          if (ar_grant) begin
            state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (window_taken && early_fits) begin
            state <= ST_EARLY;
          end else if (window_taken) begin
            state <= ST_RUN;
          end
        end
        ST_EARLY: begin
          if (ar_grant) begin
            state <= ST_RUN;
          end
        end
        ST_ERROR: begin
          if (seg_ready) begin
            state <= ST_WRITE;
          end
        end
        default: begin
          if (take) begin
            state <= ST_RESUME;
          end else if (cursor_write_grant) begin
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Burst in flight, whose beats are counted even after its lines are dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_busy  <= 1'b0;
      burst_live  <= 1'b0;
      burst_count <= '0;
      beat_count  <= '0;
    end else begin
      if (ar_grant) begin
        burst_busy  <= 1'b1;
        burst_count <= COUNT_W'(ar_len) + 1'b1;
        beat_count  <= '0;
      end else begin
        if (beat_valid) begin
          beat_count <= beat_count + 1'b1;
        end
        if (burst_done) begin
          burst_busy <= 1'b0;
        end
      end

      // Drop the lines with the window, or when the walk needs a line they do not hold
      if (ar_grant) begin
        burst_live <= 1'b1;
      end else if (window_taken || empty_window || (state == ST_RUN && step == STEP_FETCH)) begin
        burst_live <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_grant) begin
      burst_first <= read_line;
      burst_short <= (state == ST_FETCH) && retake;
    end
  end

  // Window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_ok <= 1'b0;
      window_count <= '0;
      retake <= 1'b0;
    end else begin
      if (state == ST_FETCH && ar_grant) begin
        retake <= 1'b0;
      end

      // Read at most four lines first after a retake or restart, and to the page end after a
      // cursor miss
      if (state == ST_RESUME && (from_cursor || !go_on)) begin
        retake <= !(from_cursor && !cursor_hit);
      end

      if (empty_window || (state == ST_FETCH && ar_grant)) begin
        window_ok <= 1'b0;
      end else if (window_taken) begin
        window_ok <= 1'b1;
      end
      if (window_taken) begin
        window_count <= burst_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (window_taken) begin
      window_first <= burst_first;
    end
  end

  // View registers, filled one store read at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_ok   <= '0;
      view_wait <= 1'b0;
    end else if (empty_window) begin
      view_ok   <= '0;
      view_wait <= 1'b0;
    end else begin
      view_wait <= view_grant;
      if (view_grant) begin
        view_ok[view_line[0]] <= 1'b0;
      end
      if (view_wait) begin
        view_ok[view_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (view_grant) begin
      view_slot <= view_line[0];
      view_addr[view_line[0]] <= wanted_line;
    end
    if (view_wait) begin
      view_data[view_slot] <= store_data;
      view_bad[view_slot]  <= store_err;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      req <= start_req;
      keep <= 1'b0;
      from_cursor <= !start_own;
    end

    // Go on from the place held when the request starts where the last one ended
    if (take) begin
      req.tag <= take_tag;
      req.offset <= take_offset;
      req.length <= take_length;
      keep <= 1'b0;
      go_on <= keep && (take_offset == end_pos);
      from_cursor <= 1'b0;
    end

    if (state == ST_RESUME) begin
      to_end <= req.length;
      if (!from_cursor && go_on) begin
        to_start <= '0;
      end else if (from_cursor && cursor_hit && cursor_read_data.pos == req.offset) begin
        cur <= cursor_read_data;
        to_start <= '0;
      end else begin
        cur <= restart;
        to_start <= req.offset;
      end
    end

    if (state == ST_RUN && advance) begin
      case (step)
        STEP_DROP: begin
          cur.have_desc <= 1'b0;
        end
        STEP_CUT: begin
          cur.desc_addr <= cur.desc_addr + addr_t'(chunk);
          cur.desc_left <= cur.desc_left - chunk;
          if (chunk_all) begin
            cur.have_desc <= 1'b0;
          end
          if (skipping) begin
            to_start <= to_start - chunk;
          end else begin
            to_end <= to_end - chunk;
          end
          keep <= chunk_last;
        end
        STEP_LOAD: begin
          cur.in_sqe <= 1'b0;
          if (desc_pointer) begin
            cur.next_addr <= desc_addr;
            cur.seg_left <= desc_len[31:4];
            cur.level <= (desc_type == SGL_TYPE_SEGMENT) ? LEVEL_MIDDLE : LEVEL_LAST;
          end else begin
            cur.have_desc <= 1'b1;
            cur.desc_type <= desc_type;
            cur.desc_addr <= desc_addr;
            cur.desc_left <= desc_len;
            cur.next_addr <= cur.next_addr + addr_t'(16);
            cur.seg_left  <= cur.seg_left - 1'b1;
          end
        end
        STEP_BAD: begin
          error_status <= load_status;
        end
        STEP_END: begin
          error_status <=
              make_status(SCT_GENERIC, req.is_meta ? SC_SGL_MD_LEN : SC_SGL_DATA_LEN, 1'b1);
        end
        default: begin
        end
      endcase
    end
  end

  logic unused_fields;
  assign unused_fields = ^{req.slot, raw[119:96]};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == ST_IDLE)
  else $error("fxn_walk_sgl_ctx: request given to a busy context");
  assert property (@(posedge clk) disable iff (!rst_n) start |-> start_req.length != '0)
  else $error("fxn_walk_sgl_ctx: empty request");
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid && !seg_ready |=> seg_valid && $stable(
      seg
  ))
  else $error("fxn_walk_sgl_ctx: segment changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) step == STEP_CUT |-> chunk != '0)
  else $error("fxn_walk_sgl_ctx: empty cut");
  assert property (@(posedge clk) disable iff (!rst_n) step == STEP_CUT |->
      chunk_all == (chunk == cur.desc_left))
  else $error("fxn_walk_sgl_ctx: descriptor dropped other than by the cut that uses it up");
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid && !seg.err |->
      seg.length <= CUT_W'(HOST_PAGE_BYTES))
  else $error("fxn_walk_sgl_ctx: segment longer than a page");
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> burst_busy)
  else $error("fxn_walk_sgl_ctx: descriptor line without a read");
  assert property (@(posedge clk) disable iff (!rst_n) beat_written |-> burst_busy)
  else $error("fxn_walk_sgl_ctx: descriptor line written to the store without a read");

  // Next register
  assert property (@(posedge clk) disable iff (!rst_n) queue |-> busy && !next_valid)
  else $error("fxn_walk_sgl_ctx: request queued in an idle context or a full register");
  assert property (@(posedge clk) disable iff (!rst_n) queue |-> start_req.length != '0)
  else $error("fxn_walk_sgl_ctx: empty request queued");
  assert property (@(posedge clk) disable iff (!rst_n) queue |->
      start_req.slot == req.slot && start_req.is_meta == req.is_meta &&
      start_req.sgl1_addr == req.sgl1_addr && start_req.sgl1_len == req.sgl1_len &&
      start_req.sgl1_id == req.sgl1_id && start_req.mptr == req.mptr &&
      start_req.bucket_ok == req.bucket_ok)
  else $error("fxn_walk_sgl_ctx: request of another list queued");
  assert property (@(posedge clk) disable iff (!rst_n) start && start_own |->
      start_req.slot == req.slot && start_req.is_meta == req.is_meta)
  else $error("fxn_walk_sgl_ctx: request of another list given as the list held");
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_IDLE |-> !next_valid)
  else $error("fxn_walk_sgl_ctx: idle with a request queued");

  // Bursts
  assert property (@(posedge clk) disable iff (!rst_n) ar_req |->
      {1'b0, read_line[PAGE_LINE_W-1:0]} + COUNT_W'(ar_len) < COUNT_W'(PAGE_LINES))
  else $error("fxn_walk_sgl_ctx: descriptor read crosses a page");
  assert property (@(posedge clk) disable iff (!rst_n) ar_req |->
      read_line + line_t'(ar_len) <= seg_last_line)
  else $error("fxn_walk_sgl_ctx: descriptor read past the segment");
  assert property (@(posedge clk) disable iff (!rst_n) ar_req && (retake || (state == ST_EARLY && burst_short)) |->
      ar_len < PAGE_LINE_W'(RETAKE_LINES))
  else $error("fxn_walk_sgl_ctx: first read after a retake longer than four lines");
  assert property (@(posedge clk) disable iff (!rst_n) ar_req |-> !burst_busy)
  else $error("fxn_walk_sgl_ctx: second descriptor read in flight on one ID");
  assert property (@(posedge clk) disable iff (!rst_n) !burst_busy |-> beat_count == burst_count)
  else $error("fxn_walk_sgl_ctx: beats of a read not counted");
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_EARLY |->
      window_ok && read_line[PAGE_LINE_W-1:0] == '0 &&
      ar_len < window_first[PAGE_LINE_W-1:0])
  else $error("fxn_walk_sgl_ctx: next-page read reaches the window's entries");
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && window_ok |->
      {1'b0, PAGE_LINE_W'(beat_line - window_first[PAGE_LINE_W-1:0])} >= window_count)
  else $error("fxn_walk_sgl_ctx: descriptor line written to an entry of the window");
  assert property (@(posedge clk) disable iff (!rst_n) view_req |-> state == ST_RUN && window_ok)
  else $error("fxn_walk_sgl_ctx: store read outside the window");
  assert property (@(posedge clk) disable iff (!rst_n) window_taken |-> burst_in)
  else $error("fxn_walk_sgl_ctx: lines taken before their last beat is written");
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_RUN && step == STEP_TAKE |-> !early_fits)
  else $error("fxn_walk_sgl_ctx: lines taken in a walk that should ask for the next page");

  // Lines are used only by the list that read them
  slot_t fill_slot;
  logic  fill_meta;

  always_ff @(posedge clk) begin
    if (ar_grant) begin
      fill_slot <= req.slot;
      fill_meta <= req.is_meta;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) state == ST_RUN && !cur.in_sqe && desc_here |->
      req.slot == fill_slot && req.is_meta == fill_meta)
  else $error("fxn_walk_sgl_ctx: descriptor taken from lines of another list");

  // Each view register holds a line of its own parity
  for (genvar slot = 0; slot < 2; slot++) begin : g_view_check
    assert property (@(posedge clk) disable iff (!rst_n) view_ok[slot] |-> view_addr[slot][0] == 1'(slot))
    else $error("fxn_walk_sgl_ctx: view register %0d holds a line of the other parity", slot);
  end
`endif

endmodule
