// Tracker piece and media command issue

module fxn_track_issue
  import fxn_pkg::*;
  import fxn_track_pkg::*;
#(
    parameter int unsigned NUM_NS  = 32,
    parameter int unsigned NUM_TAG = 512
) (
    input  logic          clk,
    input  logic          rst_n,
    input  ns_cfg_t       ns_cfg         [NUM_NS],
    // Pieces from the splitter
    input  logic          split_valid,
    output logic          split_ready,
    input  trk_piece_t    split_piece,
    // Pieces toward the data mover
    output logic          piece_valid,
    input  logic          piece_ready,
    output piece_t        piece,
    // Credit grants of the data mover
    input  logic          credit_valid,
    input  piece_credit_t credit,
    output logic          credit_room,
    // Verify and barrier pieces toward the space engine, with the lock a Verify piece takes
    output logic          space_valid,
    input  logic          space_ready,
    output piece_t        space_piece,
    output lock_acq_t     space_acq,
    // Barrier of the namespace of each barrier piece
    output logic          barrier_raise_valid,
    input  logic          barrier_raise_ready,
    output ns_t           barrier_raise_ns,
    // Media commands of barrier pieces
    input  logic          space_cmd_valid,
    output logic          space_cmd_ready,
    input  med_cmd_t      space_cmd,
    // Shared locks of read pieces that hold their credit
    output logic          read_acq_valid,
    input  logic          read_acq_ready,
    output lock_acq_t     read_acq,
    // Media commands of granted pieces
    input  logic          write_go_valid,
    output logic          write_go_ready,
    input  med_cmd_t      write_go,
    // Copy source reads
    input  logic          copy_cmd_valid,
    output logic          copy_cmd_ready,
    input  med_cmd_t      copy_cmd,
    // Media commands
    output logic          med_cmd_valid,
    input  logic          med_cmd_ready,
    output med_cmd_t      med_cmd,
    // Tag records
    output logic          tag_write_valid,
    output tag_t          tag_write_tag,
    output trk_tag_info_t tag_write_info
);

  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned TAG_AW = $clog2(NUM_TAG);
  // The data mover can still report four grants after it sees the room go
  localparam int unsigned READ_DEPTH = 8;
  localparam int unsigned READ_SLACK = 4;
  localparam int unsigned READ_COUNT_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned FOLD_PARTS = (GRANULE_W + BUCKET_W - 1) / BUCKET_W;

  // Lock request of a read piece, kept by tag until its grant
  typedef struct packed {
    ns_t ns;
    trk_lock_t lock;
  } read_lock_t;

  logic split_flush;
  lba_t split_slba;
  logic [NLB_W-1:0] split_nlb;
  logic credit_read;
  read_lock_t read_lock_in;
  read_lock_t read_lock;
  tag_t read_tag;
  logic to_mover;
  logic to_media;
  piece_t split_out;
  logic split_space;
  logic split_raise;
  logic raise_take;
  logic to_space;
  logic space_free;
  logic mover_free;
  logic read_push;
  lock_acq_t read_entry;
  logic [READ_COUNT_W-1:0] read_count;
  logic unused_read_ready;
  logic media_free;
  logic [3:0] media_request;
  logic [3:0] media_grant;
  logic [1:0] unused_media_index;
  logic unused_media_valid;
  med_cmd_t flush_cmd;
  ns_cfg_t split_cfg;
  bucket_t first_bucket;
  bucket_t next_bucket;
  trk_lock_t split_lock;
  logic unused_split_fields;

  // Hash a granule index into the namespace's own bucket range
  function automatic bucket_t bucket_of(input granule_t granule, input bucket_t base,
                                        input logic [3:0] shift);
    logic [FOLD_PARTS*BUCKET_W-1:0] padded;
    bucket_t fold;
    bucket_t mask;
    padded = (FOLD_PARTS * BUCKET_W)'(granule);
    fold   = '0;
    for (int i = 0; i < FOLD_PARTS; i++) begin
      fold = fold ^ padded[i*BUCKET_W+:BUCKET_W];
    end
    mask = (shift >= 4'(BUCKET_W)) ? '1 : bucket_t'((BUCKET_W + 1)'(1) << shift) - 1'b1;
    return base + (fold & mask);
  endfunction

  // Place the piece at its first block
  assign split_flush = (split_piece.op == POP_FLUSH);
  assign split_slba = split_piece.slba_base + LBA_W'(split_piece.blk_offset);
  assign split_nlb = split_flush ? '0 : NLB_W'(split_piece.nblk - 1'b1);

  // Find the buckets of the piece, one when both granules hash alike
  assign split_cfg = ns_cfg[NS_IDX_W'(split_piece.ns)];
  assign first_bucket = bucket_of(
      split_piece.granule, split_cfg.bucket_base, split_cfg.bucket_shift
  );
  assign next_bucket = bucket_of(
      split_piece.granule + 1'b1, split_cfg.bucket_base, split_cfg.bucket_shift
  );

  always_comb begin
    split_lock.two = split_piece.spans && (first_bucket != next_bucket);
    split_lock.bucket0 = first_bucket;
    split_lock.bucket1 = next_bucket;
    if (split_lock.two && (next_bucket < first_bucket)) begin
      split_lock.bucket0 = next_bucket;
      split_lock.bucket1 = first_bucket;
    end
  end

  assign unused_split_fields = ^{split_cfg, split_piece.second_slot, credit.tenant, credit.tag};

  // Offer data pieces to the data mover, and the rest to the space engine or the media
  assign mover_free = !piece_valid || piece_ready;
  assign split_space = (split_piece.op == POP_VERIFY) || (split_piece.op == POP_WRITE_ZEROES)
      || (split_piece.op == POP_WRITE_UNCORR) || (split_piece.op == POP_DEALLOCATE);
  assign space_free = !space_valid || space_ready;
  assign to_space = split_valid && split_space && space_free && (!split_raise || raise_take);
  assign to_mover = split_valid && !split_flush && !split_space && mover_free;
  assign to_media = split_valid && split_flush && media_free && media_grant[1];
  assign split_ready = to_mover || to_media || to_space;

  // Raise the barrier in the cycle a barrier piece leaves, so every later piece of its namespace
  // asks for its lock after the raise. A deallocate of one block (AD clear, or a list that failed
  // its check) raises none.
  assign split_raise = (split_piece.op == POP_WRITE_ZEROES) || (split_piece.op == POP_WRITE_UNCORR)
      || ((split_piece.op == POP_DEALLOCATE) && (split_piece.nblk != BLKCNT_W'(1)));

  // Offer the raise only with the engine register empty, so a taken raise always hands the piece
  // over
  assign barrier_raise_valid = split_valid && split_raise && !space_valid;
  assign barrier_raise_ns = split_piece.ns;
  assign raise_take = barrier_raise_valid && barrier_raise_ready;

  // Record the tag
  assign tag_write_valid = split_valid && split_ready;
  assign tag_write_tag = split_piece.tag;

  always_comb begin
    tag_write_info.slot = split_piece.slot;
    tag_write_info.home_ns = split_piece.home_ns;
    tag_write_info.tenant = split_piece.tenant;
    tag_write_info.op = split_piece.op;
    // A flush of another namespace sees that namespace's splitter offset, which has no meaning for
    // it, so flush pieces all report at block 0
    tag_write_info.blk_offset = split_flush ? '0 : split_piece.blk_offset;
    tag_write_info.ns = split_piece.ns;
    tag_write_info.slba = split_slba;
    tag_write_info.nlb = split_nlb;
    tag_write_info.fua = split_piece.fua;
    tag_write_info.deac = split_piece.deac;
    tag_write_info.lr = split_piece.lr;
    tag_write_info.lock = split_lock;
    tag_write_info.atomic = split_piece.atomic;
    tag_write_info.multi = split_piece.multi;
  end

  // Build the piece of a split step
  always_comb begin
    split_out.tag = split_piece.tag;
    split_out.slot = split_piece.slot;
    split_out.second_slot = split_piece.second_slot;
    split_out.ns = split_piece.ns;
    split_out.tenant = split_piece.tenant;
    split_out.op = split_piece.op;
    split_out.slba = split_slba;
    split_out.nblk = split_piece.nblk;
    split_out.blk_offset = split_piece.blk_offset;
    split_out.last = split_piece.last;
  end

  // Offer pieces to the data mover
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_valid <= 1'b0;
    end else if (mover_free) begin
      piece_valid <= to_mover;
    end
  end

  always_ff @(posedge clk) begin
    if (to_mover) begin
      piece <= split_out;
    end
  end

  // Hand Verify and barrier pieces to the space engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      space_valid <= 1'b0;
    end else if (space_free) begin
      space_valid <= to_space;
    end
  end

  always_ff @(posedge clk) begin
    if (to_space) begin
      space_piece <= split_out;
      space_acq.tag <= split_piece.tag;
      space_acq.ns <= split_piece.ns;
      space_acq.mode <= LOCK_SHARED;
      space_acq.two <= split_lock.two;
      space_acq.bucket0 <= split_lock.bucket0;
      space_acq.bucket1 <= split_lock.bucket1;
    end
  end

  // Keep a read piece's lock request until the data mover grants its credit
  assign read_lock_in.ns = split_piece.ns;
  assign read_lock_in.lock = split_lock;
  assign credit_read = credit_valid && (credit.op == POP_READ);

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(read_lock_t))
  ) u_read_locks (
      .clk(clk),
      .write_en(to_mover && (split_piece.op == POP_READ)),
      .write_addr(split_piece.tag[TAG_AW-1:0]),
      .write_data(read_lock_in),
      .read_en(credit_read),
      .read_addr(credit.tag[TAG_AW-1:0]),
      .read_data(read_lock)
  );

  // Ask for the shared lock in the cycle after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_push <= 1'b0;
    end else begin
      read_push <= credit_read;
    end
  end

  always_ff @(posedge clk) begin
    if (credit_read) begin
      read_tag <= credit.tag;
    end
  end

  always_comb begin
    read_entry.tag = read_tag;
    read_entry.ns = read_lock.ns;
    read_entry.mode = LOCK_SHARED;
    read_entry.two = read_lock.lock.two;
    read_entry.bucket0 = read_lock.lock.bucket0;
    read_entry.bucket1 = read_lock.lock.bucket1;
  end

  assign credit_room = (read_count <= READ_COUNT_W'(READ_DEPTH - READ_SLACK));

  fxn_lib_fifo #(
      .T(lock_acq_t),
      .DEPTH(READ_DEPTH)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_push),
      .in_ready(unused_read_ready),
      .in_data(read_entry),
      .out_valid(read_acq_valid),
      .out_ready(read_acq_ready),
      .out_data(read_acq),
      .count(read_count)
  );

  // Merge granted pieces and flushes toward the media
  always_comb begin
    flush_cmd.tag    = split_piece.tag;
    flush_cmd.tenant = split_piece.tenant;
    flush_cmd.op     = POP_FLUSH;
    flush_cmd.ns     = split_piece.ns;
    flush_cmd.slba   = '0;
    flush_cmd.nlb    = '0;
    flush_cmd.fua    = 1'b0;
    flush_cmd.lr     = 1'b0;
    flush_cmd.deac   = 1'b0;
  end

  assign media_free = !med_cmd_valid || med_cmd_ready;
  assign media_request = {copy_cmd_valid, space_cmd_valid, split_valid && split_flush, write_go_valid};

  fxn_lib_rr_arb #(
      .N(4)
  ) u_media_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(media_request),
      .advance(media_free),
      .grant(media_grant),
      .grant_index(unused_media_index),
      .grant_valid(unused_media_valid)
  );

  assign write_go_ready = media_free && media_grant[0];
  assign space_cmd_ready = media_free && media_grant[2];
  assign copy_cmd_ready = media_free && media_grant[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      med_cmd_valid <= 1'b0;
    end else if (media_free) begin
      med_cmd_valid <= (media_request != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (media_free) begin
      if (media_grant[0]) begin
        med_cmd <= write_go;
      end else if (media_grant[1]) begin
        med_cmd <= flush_cmd;
      end else if (media_grant[2]) begin
        med_cmd <= space_cmd;
      end else if (media_grant[3]) begin
        med_cmd <= copy_cmd;
      end
    end
  end

`ifndef SYNTHESIS
  logic [2:0] go_wait;

  // Count the cycles the media command queue's head waits while the media port takes commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_wait <= '0;
    end else if (write_go_valid && !write_go_ready && media_free) begin
      go_wait <= go_wait + 1'b1;
    end else begin
      go_wait <= '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) go_wait < 3'd4)
  else $error("fxn_track_issue: media command queue passed over four times");
  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> unused_read_ready)
  else $error("fxn_track_issue: read command queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
      piece_valid && !piece_ready |=> piece_valid && $stable(
      piece
  ))
  else $error("fxn_track_issue: piece changed while waiting for credit");
  assert property (@(posedge clk) disable iff (!rst_n)
      med_cmd_valid && !med_cmd_ready |=> med_cmd_valid && $stable(
      med_cmd
  ))
  else $error("fxn_track_issue: media command changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      space_valid && !space_ready |=> space_valid && $stable(
      space_piece
  ))
  else $error("fxn_track_issue: space engine piece changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
      split_valid && !split_flush |-> split_piece.nblk != '0)
  else $error("fxn_track_issue: data piece without blocks");
  assert property (@(posedge clk) disable iff (!rst_n)
      to_space && split_raise |-> raise_take)
  else $error("fxn_track_issue: barrier piece issued without its raise");
`endif

endmodule
