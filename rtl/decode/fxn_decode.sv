// Command decode and validation

module fxn_decode
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type SQE_T = sqe_t,
    parameter type CTX_T = cmd_ctx_t,
    parameter type CPL_T = cpl_req_t,
    parameter type ADMIN_T = admin_cmd_t,
    parameter type ADM_REQ_T = adm_req_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ctrl_en,
    input  ns_cfg_t                   ns_cfg     [CFG.num_ns],
    input  io_cfg_t                   io_cfg,
    input  logic     [CFG.num_qp-1:0] sq_deleting,
    // Entries from fetch
    input  logic                      sqe_valid,
    output logic                      sqe_ready,
    input  SQE_T                      sqe,
    // Context broadcast
    output logic                      ctx_valid,
    output CTX_T                      ctx,
    // Failed commands toward completion
    output logic                      cpl_valid,
    input  logic                      cpl_ready,
    output CPL_T                      cpl,
    // Admin commands toward the mailbox
    output logic                      admin_valid,
    input  logic                      admin_ready,
    output ADMIN_T                    admin,
    // I/O commands toward admission
    output logic                      adm_valid,
    input  logic                      adm_ready,
    output ADM_REQ_T                  adm,
    output logic     [CFG.num_qp-1:0] fused_held
);

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned NSID_IDX_W = $clog2(NUM_NS + 1);
  localparam int unsigned MD_W = 7;
  localparam int unsigned META_RAW_W = BLKCNT_W + MD_W;
  localparam int unsigned END_W = LBA_W + 1;
  localparam int unsigned LIMIT_W = BYTES_W + 1;
  localparam logic [31:0] NSID_ALL = 32'hFFFF_FFFF;
  localparam int unsigned MD_MAX = 64;
  localparam int unsigned PI_BYTES_16 = 8;
  localparam int unsigned PI_BYTES_32 = 16;
  localparam int unsigned REF16_W = 32;
  localparam int unsigned REF_HIGH_W = PI_REF_W - 2 * REF16_W;
  localparam int unsigned GRANULE_W = 32;
  localparam int unsigned SPAN_W = GRANULE_W + 1;
  localparam int unsigned PRINFO_PRACT = 3;
  localparam int unsigned PRINFO_REF = 0;
  localparam logic [1:0] PI_TYPE_1 = 2'd1;
  localparam logic [1:0] PI_TYPE_3 = 2'd3;

  localparam status_t STATUS_INVALID_OPCODE = make_status(SCT_GENERIC, SC_INVALID_OPCODE, 1'b1);
  localparam status_t STATUS_INVALID_FIELD = make_status(SCT_GENERIC, SC_INVALID_FIELD, 1'b1);
  localparam status_t STATUS_INVALID_NS = make_status(SCT_GENERIC, SC_INVALID_NS_FORMAT, 1'b1);
  localparam status_t STATUS_LBA_RANGE = make_status(SCT_GENERIC, SC_LBA_RANGE, 1'b1);
  localparam status_t STATUS_PRP_OFFSET = make_status(SCT_GENERIC, SC_PRP_OFFSET, 1'b1);
  localparam status_t STATUS_INVALID_PI = make_status(SCT_CMD_SPECIFIC, SC_INVALID_PI, 1'b1);
  localparam status_t STATUS_SIZE_LIMIT = make_status(SCT_CMD_SPECIFIC, SC_CMD_SIZE_LIMIT, 1'b1);
  localparam logic [3:0] DESFMT_16 = 4'h0;
  localparam logic [3:0] DESFMT_32 = 4'h1;
  localparam int unsigned COPY_ENTRY_16 = 32;
  localparam int unsigned DSM_ENTRY_SHIFT = 4;
  // Deallocate attribute, CDW11 bit 2
  localparam int unsigned DSM_AD_BIT = 354;
  localparam int unsigned COPY_ENTRY_32 = 40;

  // Check results carried down the pipeline
  typedef struct packed {
    logic field_fail;
    logic first;
    logic opcode_fail;
    logic ns_fail;
    logic format_fail;
    logic psdt_fail;
    logic prp_fail;
    logic mptr_fail;
    logic pi_on;
    logic pi_fail;
    logic acwu_fail;
    logic strip;
    logic is_data;
    logic is_verify;
    logic is_space;
    logic ranged;
    logic is_write;
    logic is_flush;
    logic flush_all;
    logic is_copy;
    logic is_dsm;
    logic dsm_list;
    logic desfmt_fail;
    logic msrc_fail;
    logic [NS_IDX_W-1:0] ns_index;
  } checks_t;

  typedef struct packed {
    logic extended;
    logic lba_4k;
    logic [MD_W-1:0] md_bytes;
    logic [NSZE_W-1:0] nsze;
    logic [15:0] nabo;
    logic [GRANULE_W-1:0] granule_mask;
  } format_t;

  // Stage 1, fields and namespace lookup
  logic field_valid;
  SQE_T field_entry;
  logic field_free;
  logic [7:0] field_opcode;
  logic [1:0] field_fuse;
  logic [31:0] field_nsid;
  logic field_nsid_in_range;
  logic [NS_IDX_W-1:0] field_ns_index;
  ns_cfg_t field_ns;
  logic [3:0] field_prinfo;
  logic [3:0] field_prinfor;
  logic [7:0] field_ranges_less;
  logic [3:0] field_desfmt;
  bytes_t field_list_bytes;
  bytes_t field_copy_bytes;
  bytes_t field_dsm_bytes;
  logic [LBA_W-1:0] field_slba;
  logic [PI_REF_W-1:0] field_ref80;
  logic field_pi_on;
  logic field_ref_match;
  logic [MD_W-1:0] field_pi_bytes;
  checks_t field_checks;
  format_t field_format;
  blkcnt_t field_blocks;

  // Stage 2, range sum and metadata product
  logic sum_valid;
  SQE_T sum_entry;
  logic sum_free;
  checks_t sum_checks;
  format_t sum_format;
  blkcnt_t sum_blocks;

  // Stage 3, range compare and byte counts
  logic range_valid;
  SQE_T range_entry;
  logic range_free;
  checks_t range_checks;
  format_t range_format;
  blkcnt_t range_blocks;
  logic [END_W-1:0] range_end;
  bytes_t range_data_raw;
  logic [META_RAW_W-1:0] range_meta_raw;
  logic [GRANULE_W-1:0] range_offset;
  logic [SPAN_W-1:0] range_span;
  logic [SPAN_W-1:0] range_span_limit;
  logic range_atomic_fail;
  logic range_lba_fail;
  bytes_t range_data_bytes;
  bytes_t range_list_bytes;
  bytes_t sum_list_bytes;
  bytes_t range_meta_bytes;

  // Stage 4, transfer limit and status
  logic status_valid;
  SQE_T status_entry;
  logic status_free;
  checks_t status_checks;
  blkcnt_t status_blocks;
  logic status_lba_fail;
  logic status_atomic_fail;
  bytes_t status_data_bytes;
  bytes_t status_meta_bytes;
  logic [LIMIT_W-1:0] transfer_limit;
  logic mdts_fail;
  logic rest_fail;
  status_t rest_status;
  CTX_T ctx_next;
  ADM_REQ_T adm_next;
  logic route_ready;
  logic advance;

  logic running;
  logic unused_fields;

  assign unused_fields = ^{
    io_cfg.admit_window,
    io_cfg.read_cap,
    io_cfg.coal_tick,
    field_ns,
    range_format.lba_4k,
    range_format.md_bytes,
    range_format.nabo,
    status_checks.is_flush,
    status_checks.is_verify,
    status_checks.is_dsm,
    status_checks.is_space,
    status_checks.ranged,
    status_checks.flush_all,
    status_checks.strip,
    status_checks.acwu_fail
  };

  // Hold ready low through reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Move the pipeline when the next stage is free
  assign status_free = !status_valid || route_ready;
  assign range_free = !range_valid || status_free;
  assign sum_free = !sum_valid || range_free;
  assign field_free = !field_valid || sum_free;
  assign sqe_ready = running && field_free;
  assign advance = status_valid && route_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_valid <= 1'b0;
      sum_valid <= 1'b0;
      range_valid <= 1'b0;
      status_valid <= 1'b0;
    end else begin
      if (field_free) field_valid <= sqe_valid && sqe_ready;
      if (sum_free) sum_valid <= field_valid;
      if (range_free) range_valid <= sum_valid;
      if (status_free) status_valid <= range_valid;
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    if (sqe_valid && sqe_ready) begin
      field_entry <= sqe;
    end
  end

  assign field_opcode = field_entry.sqe[7:0];
  assign field_fuse = field_entry.sqe[9:8];
  assign field_nsid = field_entry.sqe[63:32];
  assign field_nsid_in_range = (field_nsid != '0) && (field_nsid <= 32'(NUM_NS));
  assign field_ns_index = NS_IDX_W'(field_nsid[NSID_IDX_W-1:0] - 1'b1);
  assign field_ns = ns_cfg[field_ns_index];

  // Take the initial reference tag, 80 bits with the 32b Guard from CDW2, CDW3 and CDW14
  assign field_prinfo = field_entry.sqe[413:410];

  // Copy fields in CDW12: NR, descriptor format and PRINFOR
  assign field_ranges_less = field_entry.sqe[391:384];
  assign field_desfmt = field_entry.sqe[395:392];
  assign field_prinfor = field_entry.sqe[399:396];
  assign field_copy_bytes = (bytes_t'(field_ranges_less) + 1'b1) *
      ((field_desfmt == DESFMT_32) ? bytes_t'(COPY_ENTRY_32) : bytes_t'(COPY_ENTRY_16));

  // Dataset Management ranges are 16 bytes each, NR in CDW10 bits 7:0
  assign field_dsm_bytes = (bytes_t'(field_entry.sqe[327:320]) + 1'b1) << DSM_ENTRY_SHIFT;
  assign field_list_bytes = (field_opcode == OPC_DSM) ? field_dsm_bytes : field_copy_bytes;
  assign field_slba = field_entry.sqe[383:320];
  assign field_ref80 = {
    field_entry.sqe[64+:REF_HIGH_W], field_entry.sqe[127:96], field_entry.sqe[479:448]
  };
  assign field_pi_on = (field_ns.pi_type != '0);
  assign field_pi_bytes = field_ns.guard32 ? MD_W'(PI_BYTES_32) : MD_W'(PI_BYTES_16);
  assign field_ref_match = field_ns.guard32 ? (field_ref80 == PI_REF_W'(field_slba)) :
      (field_ref80[REF16_W-1:0] == field_slba[REF16_W-1:0]);

  // Look up the namespace and run the checks that need no arithmetic
  always_comb begin
    field_checks = '0;
    field_checks.is_data = (field_opcode == OPC_READ) || (field_opcode == OPC_WRITE) ||
        (field_opcode == OPC_COMPARE);
    field_checks.is_verify = (field_opcode == OPC_VERIFY);
    field_checks.is_space = (field_opcode == OPC_WRITE_ZEROES) || (field_opcode == OPC_WRITE_UNCORR);
    field_checks.ranged = field_checks.is_data || field_checks.is_verify || field_checks.is_space;
    field_checks.is_write = (field_opcode == OPC_WRITE);
    field_checks.is_flush = (field_opcode == OPC_FLUSH);
    field_checks.is_copy = (field_opcode == OPC_COPY);
    field_checks.is_dsm = (field_opcode == OPC_DSM);
    field_checks.dsm_list = field_checks.is_dsm && field_entry.sqe[DSM_AD_BIT];
    field_checks.flush_all = field_checks.is_flush && (field_nsid == NSID_ALL);
    field_checks.ns_index = field_checks.flush_all ? '0 : field_ns_index;
    field_checks.field_fail = (field_fuse == FUSE_RSVD) ||
        ((field_fuse == FUSE_FIRST) && (field_opcode != OPC_COMPARE));
    field_checks.first = (field_fuse == FUSE_FIRST) && (field_opcode == OPC_COMPARE);
    field_checks.opcode_fail = !field_checks.ranged && !field_checks.is_flush &&
        !field_checks.is_copy && !field_checks.is_dsm;
    field_checks.ns_fail = !field_checks.flush_all &&
        (!field_nsid_in_range || !field_ns.valid || (field_ns.tenant != field_entry.tenant));
    field_checks.format_fail = !field_checks.flush_all &&
        ((field_ns.md_bytes[2:0] != '0) || (field_ns.md_bytes > MD_W'(MD_MAX)) ||
         (field_pi_on && (field_ns.md_bytes < field_pi_bytes)));
    field_checks.psdt_fail = (field_entry.sqe[15:14] == PSDT_RESERVED);

    // PRINFO is ignored on a namespace without PI. A Copy keeps PRINFOW where a Write keeps
    // PRINFO, for its destination writes, and a Write Zeroes keeps it for the PI it generates.
    field_checks.pi_on = (field_checks.is_data || field_checks.is_verify || field_checks.is_copy ||
        (field_opcode == OPC_WRITE_ZEROES)) && field_pi_on;
    field_checks.pi_fail = field_pi_on && (
        (((field_opcode == OPC_COMPARE) || field_checks.is_verify) && field_prinfo[PRINFO_PRACT]) ||
        ((field_checks.is_data || field_checks.is_verify || field_checks.is_copy) &&
         field_prinfo[PRINFO_REF] &&
         ((field_ns.pi_type == PI_TYPE_3) || ((field_ns.pi_type == PI_TYPE_1) && !field_ref_match))) ||
        (field_checks.is_copy && field_prinfor[PRINFO_REF] && (field_ns.pi_type == PI_TYPE_3)));

    // A Copy's descriptor format must match the Guard size on a namespace with PI
    field_checks.desfmt_fail = field_checks.is_copy &&
        (((field_desfmt != DESFMT_16) && (field_desfmt != DESFMT_32)) ||
         (field_pi_on && (field_desfmt != (field_ns.guard32 ? DESFMT_32 : DESFMT_16))));
    field_checks.msrc_fail = field_checks.is_copy && (field_ranges_less > field_ns.msrc);
    field_checks.strip = field_checks.is_data && field_pi_on && field_prinfo[PRINFO_PRACT] &&
        (field_ns.md_bytes == field_pi_bytes);
    field_checks.acwu_fail = (field_entry.sqe[399:384] > field_ns.acwu);

    field_checks.prp_fail = (field_checks.is_data || field_checks.is_copy || field_checks.dsm_list) &&
        (field_entry.sqe[15:14] == PSDT_PRP) &&
        (field_entry.sqe[193:192] != 2'b00);
    field_checks.mptr_fail = field_checks.is_data && (field_ns.md_bytes != '0) &&
        !field_ns.extended && !field_checks.strip &&
        ((field_entry.sqe[129:128] != 2'b00) ||
         ((field_entry.sqe[15:14] == PSDT_SGL_META) && field_entry.sqe[130]));
  end

  assign field_format = '{
          extended: field_ns.extended,
          lba_4k: field_ns.lba_4k,
          md_bytes: field_ns.md_bytes,
          nsze: field_ns.nsze,
          nabo: field_ns.nabo,
          granule_mask: (GRANULE_W'(1) << field_ns.granule_shift) - 1'b1
      };
  assign field_blocks = blkcnt_t'(field_entry.sqe[399:384]) + 1'b1;

  // Stage 2
  always_ff @(posedge clk) begin
    if (field_valid && sum_free) begin
      sum_entry  <= field_entry;
      sum_checks <= field_checks;
      sum_format <= field_format;
      sum_blocks <= field_blocks;
      sum_list_bytes <= field_list_bytes;
    end
  end

  // Add the block count to SLBA with a carry, so a range past 2^64 is caught
  always_ff @(posedge clk) begin
    if (sum_valid && range_free) begin
      range_entry <= sum_entry;
      range_checks <= sum_checks;
      range_format <= sum_format;
      range_blocks <= sum_blocks;
      range_list_bytes <= sum_list_bytes;
      range_end <= END_W'(sum_entry.sqe[383:320]) + END_W'(sum_blocks);
      range_data_raw <= bytes_t'(sum_blocks) << (sum_format.lba_4k ? 12 : 9);
      range_meta_raw <= META_RAW_W'(sum_blocks) * META_RAW_W'(sum_format.md_bytes);
      range_offset <= (sum_entry.sqe[351:320] - GRANULE_W'(sum_format.nabo)) &
          sum_format.granule_mask;
    end
  end

  // Stage 3, a fused pair may touch at most two lock granules
  assign range_span = SPAN_W'(range_offset) + SPAN_W'(range_entry.sqe[399:384]);
  assign range_span_limit = {range_format.granule_mask, 1'b1};
  assign range_atomic_fail = range_checks.acwu_fail || (range_span > range_span_limit);

  assign range_lba_fail = range_checks.ranged &&
      ((range_end[END_W-1:NSZE_W] != '0) || (range_end[NSZE_W-1:0] > range_format.nsze));

  always_comb begin
    range_data_bytes = '0;
    range_meta_bytes = '0;
    if (range_checks.is_data && !range_checks.strip) begin
      if (range_format.extended) begin
        range_data_bytes = range_data_raw + bytes_t'(range_meta_raw);
      end else begin
        range_data_bytes = range_data_raw;
        range_meta_bytes = bytes_t'(range_meta_raw);
      end
    end else if (range_checks.is_data) begin
      range_data_bytes = range_data_raw;
    end else if (range_checks.is_copy || range_checks.dsm_list) begin
      range_data_bytes = range_list_bytes;
    end
  end

  always_ff @(posedge clk) begin
    if (range_valid && status_free) begin
      status_entry <= range_entry;
      status_checks <= range_checks;
      status_blocks <= range_blocks;
      status_lba_fail <= range_lba_fail;
      status_atomic_fail <= range_atomic_fail;
      status_data_bytes <= range_data_bytes;
      status_meta_bytes <= range_meta_bytes;
    end
  end

  // Stage 4, the transfer counts metadata only when it is interleaved
  assign transfer_limit = LIMIT_W'(HOST_PAGE_BYTES) << io_cfg.mdts;
  assign mdts_fail = status_checks.is_data && (LIMIT_W'(status_data_bytes) > transfer_limit);

  // Take the first failing check after the fused ones
  always_comb begin
    rest_fail   = 1'b1;
    rest_status = STATUS_SUCCESS;
    if (status_checks.opcode_fail) begin
      rest_status = STATUS_INVALID_OPCODE;
    end else if (status_checks.ns_fail || status_checks.format_fail) begin
      rest_status = STATUS_INVALID_NS;
    end else if (status_checks.psdt_fail) begin
      rest_status = STATUS_INVALID_FIELD;
    end else if (status_checks.desfmt_fail) begin
      rest_status = STATUS_INVALID_FIELD;
    end else if (status_checks.msrc_fail) begin
      rest_status = STATUS_SIZE_LIMIT;
    end else if (status_checks.pi_fail) begin
      rest_status = STATUS_INVALID_PI;
    end else if (status_lba_fail) begin
      rest_status = STATUS_LBA_RANGE;
    end else if (mdts_fail) begin
      rest_status = STATUS_INVALID_FIELD;
    end else if (status_checks.prp_fail) begin
      rest_status = STATUS_PRP_OFFSET;
    end else if (status_checks.mptr_fail) begin
      rest_status = STATUS_INVALID_FIELD;
    end else begin
      rest_fail = 1'b0;
    end
  end

  // Assemble the context and the admission request
  always_comb begin
    ctx_next = '0;
    ctx_next.slot = status_entry.slot;
    ctx_next.sqid = status_entry.qid;
    ctx_next.cqid = status_entry.cqid;
    ctx_next.cid = status_entry.sqe[31:16];
    ctx_next.tenant = status_entry.tenant;
    ctx_next.opcode = status_entry.sqe[7:0];
    ctx_next.fuse = fuse_e'(status_entry.sqe[9:8]);
    ctx_next.psdt = status_entry.sqe[15:14];
    ctx_next.nsid = status_entry.sqe[63:32];
    ctx_next.ns = ns_t'(status_checks.ns_index);
    ctx_next.cdw2 = status_entry.sqe[95:64];
    ctx_next.cdw3 = status_entry.sqe[127:96];
    ctx_next.mptr = status_entry.sqe[191:128];
    ctx_next.prp1 = status_entry.sqe[255:192];
    ctx_next.prp2 = status_entry.sqe[319:256];
    ctx_next.slba = status_entry.sqe[383:320];
    ctx_next.nlb = status_entry.sqe[399:384];
    ctx_next.prinfo = status_checks.pi_on ? status_entry.sqe[413:410] : '0;
    ctx_next.fua = status_entry.sqe[414];
    ctx_next.lr = status_entry.sqe[415];
    ctx_next.cdw10 = status_entry.sqe[351:320];
    ctx_next.cdw11 = status_entry.sqe[383:352];
    ctx_next.cdw12 = status_entry.sqe[415:384];
    ctx_next.cdw13 = status_entry.sqe[447:416];
    ctx_next.cdw14 = status_entry.sqe[479:448];
    ctx_next.cdw15 = status_entry.sqe[511:480];
    ctx_next.data_bytes = status_data_bytes;
    ctx_next.meta_bytes = status_meta_bytes;
  end

  always_comb begin
    adm_next = '0;
    adm_next.slot = status_entry.slot;
    adm_next.sqid = status_entry.qid;
    adm_next.ns = ns_t'(status_checks.ns_index);
    adm_next.tenant = status_entry.tenant;
    adm_next.is_write = status_checks.is_write;
    if (status_checks.is_data) begin
      adm_next.bytes  = status_data_bytes + status_meta_bytes;
      adm_next.blocks = status_blocks;
    end
  end

  // Broadcast the context as the entry enters routing, a cycle or more before its request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= 1'b0;
    end else begin
      ctx_valid <= advance;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      ctx <= ctx_next;
    end
  end

  fxn_decode_route #(
      .CFG(CFG),
      .SQE_T(SQE_T),
      .CPL_T(CPL_T),
      .ADMIN_T(ADMIN_T),
      .ADM_REQ_T(ADM_REQ_T)
  ) u_route (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_en(ctrl_en),
      .sq_deleting(sq_deleting),
      .in_valid(status_valid),
      .in_ready(route_ready),
      .in_entry(status_entry),
      .in_field_fail(status_checks.field_fail),
      .in_first(status_checks.first),
      .in_rest_fail(rest_fail),
      .in_rest_status(rest_status),
      .in_atomic_fail(status_atomic_fail),
      .in_adm(adm_next),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl(cpl),
      .admin_valid(admin_valid),
      .admin_ready(admin_ready),
      .admin(admin),
      .adm_valid(adm_valid),
      .adm_ready(adm_ready),
      .adm(adm),
      .fused_held(fused_held)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      sqe_valid && !sqe_ready |=> sqe_valid && $stable(
      sqe
  ))
  else $error("fxn_decode: entry changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> adm.bytes <= 32'h1FFF_FFFF)
  else $error("fxn_decode: admission bytes out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid && !status_checks.is_data && !status_checks.is_copy && !status_checks.dsm_list
      |-> status_data_bytes == '0)
  else $error("fxn_decode: data bytes on a command without data");

  // Follow every slot from its entry to the output that takes it
  localparam int unsigned NUM_SLOT = 2 ** SLOT_W;
  localparam int unsigned HELD_W = SLOT_W + 1;

  logic [NUM_SLOT-1:0] in_decode;
  logic [NUM_SLOT-1:0] ctx_sent;
  logic [NUM_SLOT-1:0] rejected;
  logic sqe_take;
  logic cpl_take;
  logic admin_take;
  logic adm_take;
  logic pair_take;

  assign sqe_take = sqe_valid && sqe_ready;
  assign cpl_take = cpl_valid && cpl_ready;
  assign admin_take = admin_valid && admin_ready;
  assign adm_take = adm_valid && adm_ready;
  assign pair_take = adm_take && adm.fused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_decode <= '0;
      ctx_sent <= '0;
      rejected <= '0;
    end else begin
      if (cpl_take) begin
        in_decode[cpl.slot] <= 1'b0;
      end
      if (admin_take) begin
        in_decode[admin.slot] <= 1'b0;
      end
      if (adm_take) begin
        in_decode[adm.slot] <= 1'b0;
      end
      if (pair_take) begin
        in_decode[adm.second_slot] <= 1'b0;
      end
      if (ctx_valid) begin
        ctx_sent[ctx.slot] <= 1'b1;
      end
      if (advance) begin
        rejected[status_entry.slot] <= status_checks.field_fail || rest_fail;
      end
      if (sqe_take) begin
        in_decode[sqe.slot] <= 1'b1;
        ctx_sent[sqe.slot] <= 1'b0;
        rejected[sqe.slot] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) sqe_take |-> !in_decode[sqe.slot])
  else $error("fxn_decode: entry for slot %0d, which decode still holds", sqe.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_valid |-> in_decode[ctx.slot] && !ctx_sent[ctx.slot])
  else $error("fxn_decode: second context for slot %0d", ctx.slot);

  // Pass each command on once, after its context, and never a failed one to admission
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take |-> in_decode[cpl.slot] && ctx_sent[cpl.slot])
  else $error("fxn_decode: completion for slot %0d, which decode does not hold", cpl.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
      admin_take |-> in_decode[admin.slot] && ctx_sent[admin.slot])
  else $error("fxn_decode: admin command for slot %0d, which decode does not hold", admin.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_take |-> in_decode[adm.slot] && ctx_sent[adm.slot] && !rejected[adm.slot])
  else $error("fxn_decode: admission of slot %0d, which decode does not hold or rejected", adm.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_take |-> adm.second_slot != adm.slot && in_decode[adm.second_slot]
      && ctx_sent[adm.second_slot] && !rejected[adm.second_slot])
  else $error("fxn_decode: fused second slot %0d not held, or rejected", adm.second_slot);
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take && admin_take |-> cpl.slot != admin.slot)
  else $error("fxn_decode: slot %0d passed on twice", cpl.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take && adm_take |-> cpl.slot != adm.slot && !(adm.fused && cpl.slot == adm.second_slot))
  else $error("fxn_decode: slot %0d passed on twice", cpl.slot);
  assert property (@(posedge clk) disable iff (!rst_n)
      admin_take && adm_take |-> admin.slot != adm.slot
      && !(adm.fused && admin.slot == adm.second_slot))
  else $error("fxn_decode: slot %0d passed on twice", admin.slot);

  // Hold every command in exactly one place: count the places against the commands held
  logic [HELD_W-1:0] held_count;
  logic [1:0] pairs_queued;
  logic [HELD_W+1:0] in_places;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count <= '0;
      pairs_queued <= '0;
    end else begin
      held_count <= held_count + HELD_W'(sqe_take) - HELD_W'(cpl_take) - HELD_W'(admin_take)
          - HELD_W'(adm_take) - HELD_W'(pair_take);
      pairs_queued <= pairs_queued + 2'(u_route.route_adm_push && u_route.route_adm_data.fused)
          - 2'(pair_take);
    end
  end

  assign in_places = (HELD_W + 2)'(field_valid) + (HELD_W + 2)'(sum_valid)
      + (HELD_W + 2)'(range_valid) + (HELD_W + 2)'(status_valid)
      + (HELD_W + 2)'(u_route.route_valid) + (HELD_W + 2)'($countones(fused_held))
      + (HELD_W + 2)'(u_route.cpl_count) + (HELD_W + 2)'(u_route.admin_count)
      + (HELD_W + 2)'(u_route.adm_count) + (HELD_W + 2)'(pairs_queued);

  assert property (@(posedge clk) disable iff (!rst_n) in_places == (HELD_W + 2)'(held_count))
  else $error("fxn_decode: %0d commands in its stages against %0d held", in_places, held_count);
`endif

endmodule
