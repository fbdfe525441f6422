// Protection settings of granted pieces

module fxn_dmov_pictl
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type CTX_T = cmd_ctx_t,
    parameter type PIECE_T = piece_t
) (
    input  logic    clk,
    input  logic    rst_n,
    input  ns_cfg_t ns_cfg           [CFG.num_ns],
    // Context broadcast
    input  logic    ctx_valid,
    input  CTX_T    ctx,
    output logic    ctx_strip,
    // Pieces from the tracker, passed on to the allocator
    input  logic    piece_valid,
    output logic    piece_ready,
    input  PIECE_T  piece,
    output logic    alloc_piece_valid,
    input  logic    alloc_piece_ready,
    // A Verify setting asks for a free table cycle, three cycles after this one
    input  logic    slot_request,
    // Settings of each piece, and of the write half of a Compare-and-Write
    output logic    ctl_valid,
    output logic    read_ctl_valid,
    output tag_t    ctl_tag,
    output pi_ctl_t ctl
);

  localparam int unsigned REF_LOW_W = PI_REF_W / 2;
  localparam int unsigned SLOT_AW = $clog2(CFG.num_slot);
  localparam int unsigned NS_AW = $clog2(CFG.num_ns);

  logic [NS_AW-1:0] ctx_ns_index;

  // A command with PRACT set whose metadata is exactly the PI moves no metadata with the host
  assign ctx_ns_index = ctx.ns[NS_AW-1:0];
  assign ctx_strip = ctx.prinfo[3] && (ns_cfg[ctx_ns_index].pi_type != '0) &&
      (ns_cfg[ctx_ns_index].md_bytes == (ns_cfg[ctx_ns_index].guard32 ? 7'd16 : 7'd8));

  // Protection fields of each command, by slot
  typedef struct packed {
    logic [3:0] prinfo;
    logic [PI_REF_W-1:0] ilbrt;
    logic [15:0] app_tag;
    logic [15:0] app_mask;
  } pi_cmd_t;

  pi_cmd_t pi_cmd_in;
  pi_cmd_t pi_cmd;
  logic pi_lookup_valid;
  logic pi_lookup_write_only;
  tag_t pi_lookup_tag;
  ns_t pi_lookup_ns;
  lba_t pi_lookup_slba;
  blkcnt_t pi_lookup_offset;
  logic pi_lookup_write;
  logic [1:0] pi_type;
  logic [NS_AW-1:0] pi_ns_index;
  logic [REF_LOW_W:0] pi_low_sum;
  pi_ctl_t pi_ctl_next;
  logic pi_carry_next;
  logic pi_sum_valid;
  logic pi_sum_write_only;
  tag_t pi_sum_tag;
  pi_ctl_t pi_sum_ctl;
  logic pi_sum_carry;
  pi_ctl_t pi_ctl_done;
  logic pi_ctl_valid;
  logic caw_lookup;
  logic pi_ctl_write_only;
  logic pi_lookup_copy;
  logic pi_sum_copy;
  logic pi_ctl_copy;
  logic piece_take;
  logic presented;
  logic slot_pending;
  logic slot_want;
  logic slot_hold;
  slot_t caw_write_slot;
  logic [SLOT_AW-1:0] pi_read_slot;

  // Look up a piece's settings as the tracker hands it over
  assign piece_take = piece_valid && piece_ready;

  // Hold the next piece back for a cycle after a Compare-and-Write, whose write half needs a
  // second lookup with the Write's slot, and for a cycle a Verify or Copy setting asks for. The
  // slot hold waits for a piece the allocator has not seen yet, because a presented piece must
  // stay valid, and ends at the first cycle without a take.
  assign slot_want = slot_request || slot_pending;
  assign slot_hold = slot_want && !presented;
  assign alloc_piece_valid = piece_valid && !caw_lookup && !slot_hold;
  assign piece_ready = alloc_piece_ready && !caw_lookup && !slot_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presented <= 1'b0;
      slot_pending <= 1'b0;
    end else begin
      presented <= alloc_piece_valid && !alloc_piece_ready;
      slot_pending <= slot_want && piece_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      caw_lookup <= 1'b0;
    end else begin
      caw_lookup <= piece_take && (piece.op == POP_CAW);
    end
  end

  always_ff @(posedge clk) begin
    if (piece_take) begin
      caw_write_slot <= piece.second_slot;
    end
  end

  assign pi_read_slot = caw_lookup ? caw_write_slot[SLOT_AW-1:0] : piece.slot[SLOT_AW-1:0];

  assign pi_cmd_in.prinfo = ctx.prinfo;
  assign pi_cmd_in.ilbrt = PI_REF_W'({ctx.cdw2[15:0], ctx.cdw3, ctx.cdw14});
  assign pi_cmd_in.app_tag = ctx.cdw15[15:0];
  assign pi_cmd_in.app_mask = ctx.cdw15[31:16];

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(pi_cmd_t))
  ) u_pi_cmds (
      .clk(clk),
      .write_en(ctx_valid),
      .write_addr(ctx.slot[SLOT_AW-1:0]),
      .write_data(pi_cmd_in),
      .read_en(piece_take || caw_lookup),
      .read_addr(pi_read_slot),
      .read_data(pi_cmd)
  );

  // Hold the granted piece while its command is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi_lookup_valid <= 1'b0;
      pi_sum_valid <= 1'b0;
      pi_ctl_valid <= 1'b0;
      pi_lookup_write_only <= 1'b0;
      pi_sum_write_only <= 1'b0;
      pi_ctl_write_only <= 1'b0;
    end else begin
      pi_lookup_valid <= piece_take || caw_lookup;
      pi_sum_valid <= pi_lookup_valid;
      pi_ctl_valid <= pi_sum_valid;
      pi_lookup_write_only <= caw_lookup;
      pi_sum_write_only <= pi_lookup_write_only;
      pi_ctl_write_only <= pi_sum_write_only;
    end
  end

  // The Copy engine gives the media port the settings of each source read itself
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pi_lookup_copy <= 1'b0;
      pi_sum_copy <= 1'b0;
      pi_ctl_copy <= 1'b0;
    end else begin
      pi_lookup_copy <= piece_take && (piece.op == POP_COPY_WRITE);
      pi_sum_copy <= pi_lookup_copy;
      pi_ctl_copy <= pi_sum_copy;
    end
  end

  // The write half of a Compare-and-Write keeps the piece fields of the cycle before
  always_ff @(posedge clk) begin
    if (caw_lookup) begin
      pi_lookup_write <= 1'b1;
    end else if (piece_take) begin
      pi_lookup_tag <= piece.tag;
      pi_lookup_ns <= piece.ns;
      pi_lookup_slba <= piece.slba;
      pi_lookup_offset <= piece.blk_offset;
      pi_lookup_write <= (piece.op == POP_WRITE) || (piece.op == POP_COPY_WRITE) ||
          (piece.op == POP_ZEROES_PI);
    end
  end

  // Settings of the piece, with the reference tag of its first block
  assign pi_ns_index = pi_lookup_ns[NS_AW-1:0];
  assign pi_type = ns_cfg[pi_ns_index].pi_type;
  assign pi_low_sum = {1'b0, pi_cmd.ilbrt[REF_LOW_W-1:0]} + (REF_LOW_W + 1)'(pi_lookup_offset);

  always_comb begin
    pi_ctl_next = '0;
    pi_ctl_next.pi_type = pi_type;
    pi_ctl_next.guard32 = ns_cfg[pi_ns_index].guard32;
    pi_ctl_next.lba_4k = ns_cfg[pi_ns_index].lba_4k;
    pi_ctl_next.md_bytes = ns_cfg[pi_ns_index].md_bytes;
    pi_ctl_next.app_tag = pi_cmd.app_tag;
    pi_ctl_next.app_mask = pi_cmd.app_mask;
    pi_ctl_next.chk_guard = pi_cmd.prinfo[2];
    pi_ctl_next.chk_app = pi_cmd.prinfo[1];
    pi_ctl_next.chk_ref = pi_cmd.prinfo[0] && (pi_type != 2'd3);
    pi_carry_next = 1'b0;
    case (pi_type)
      2'd1: pi_ctl_next.ref_tag = PI_REF_W'(pi_lookup_slba);
      2'd2: begin
        pi_ctl_next.ref_tag = {pi_cmd.ilbrt[PI_REF_W-1:REF_LOW_W], pi_low_sum[REF_LOW_W-1:0]};
        pi_carry_next = pi_low_sum[REF_LOW_W];
      end
      default: pi_ctl_next.ref_tag = pi_cmd.ilbrt;
    endcase
    if (pi_type == '0) begin
      pi_ctl_next.mode = PI_PASS;
    end else if (pi_lookup_write && pi_cmd.prinfo[3]) begin
      pi_ctl_next.mode = PI_INSERT;
    end else if (pi_cmd.prinfo[2:0] != '0) begin
      pi_ctl_next.mode = PI_CHECK;
    end else begin
      pi_ctl_next.mode = PI_PASS;
    end
  end

  // Add the block offset in two halves, the carry crossing a register
  always_ff @(posedge clk) begin
    pi_sum_tag   <= pi_lookup_tag;
    pi_sum_ctl   <= pi_ctl_next;
    pi_sum_carry <= pi_carry_next;
  end

  always_comb begin
    pi_ctl_done = pi_sum_ctl;
    pi_ctl_done.ref_tag[PI_REF_W-1:REF_LOW_W] = pi_sum_ctl.ref_tag[PI_REF_W-1:REF_LOW_W] +
        (PI_REF_W - REF_LOW_W)'(pi_sum_carry);
  end

  always_ff @(posedge clk) begin
    ctl_tag <= pi_sum_tag;
    ctl <= pi_ctl_done;
  end

  // The media port checks reads, so it never sees the settings of a write half
  assign ctl_valid = pi_ctl_valid;
  assign read_ctl_valid = pi_ctl_valid && !pi_ctl_write_only && !pi_ctl_copy;

  logic unused_fields;
  assign unused_fields = ^{ctx, piece};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) caw_lookup |-> !piece_take)
  else $error("fxn_dmov_pictl: piece taken during the second lookup of a Compare-and-Write");
`endif

endmodule
