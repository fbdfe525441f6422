// Register reads

module fxn_regs_read
  import fxn_pkg::*;
  import fxn_regs_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type EVENT_T = event_t
) (
    input  logic                             clk,
    // Read held by the bus interface, and what holds it back
    input  logic                             ar_held,
    input  logic        [   LITE_ADDR_W-1:2] ar_addr,
    input  logic                             ar_privileged,
    input  logic                             read_stage,
    input  logic                             s_rvalid,
    input  logic                             aw_held,
    input  logic                             s_awvalid,
    input  logic                             msix_busy,
    input  logic                             move_busy,
    input  logic                             data_write_pending,
    output logic                             read_fire,
    output target_t                          read_target,
    output target_t                          read_stage_target,
    // Read actions taken elsewhere
    output logic                             data_read,
    output logic                             msix_read,
    output logic                             mailbox_read,
    output logic                             event_pop,
    // Host registers
    input  logic        [              31:0] cc,
    input  logic        [              31:0] aqa,
    input  logic        [              63:0] asq,
    input  logic        [              63:0] acq,
    input  logic                             csts_rdy,
    input  logic        [               1:0] csts_shst,
    // Firmware registers and status
    input  logic        [               2:0] irq_mask,
    input  logic        [               3:0] io_mdts,
    input  logic        [              31:0] admit_window,
    input  logic        [              19:0] read_cap,
    input  logic        [              19:0] coal_tick,
    input  logic        [              31:0] arb_word,
    input  qid_t                             qcmd_qid,
    input  qidx_t                            qcmd_size,
    input  logic        [              63:0] qcmd_base,
    input  logic        [              31:0] qcmd_attr,
    input  logic        [              31:0] adm_cpl_dw0,
    input  logic        [              63:0] move_host,
    input  logic        [ MOVE_OFFSET_W-1:0] move_ram,
    input  logic        [    MOVE_LEN_W-1:0] move_len,
    input  logic                             move_done,
    input  logic        [ MOVE_RESULT_W-1:0] move_result,
    input  logic        [               1:0] ctrl_phase,
    input  logic                             fw_busy,
    input  logic        [               2:0] last_op,
    input  logic        [               3:0] last_status,
    // Event queue and admin mailbox
    input  logic                             event_head_valid,
    input  EVENT_T                           event_head,
    input  logic        [               4:0] event_count,
    input  logic                             event_overflow,
    input  logic                             mailbox_valid,
    input  slot_t                            mailbox_slot,
    input  logic        [               4:0] mailbox_count,
    input  logic        [         SQE_W-1:0] mailbox_sqe,
    // Tables, MSI-X and the data RAM
    input  logic        [   LITE_DATA_W-1:0] msix_words       [3],
    input  logic        [    CFG.num_qp-1:0] msix_mask,
    input  logic        [    CFG.num_qp-1:0] msix_pending,
    input  logic        [   LITE_DATA_W-1:0] data_read_value,
    input  logic        [              31:0] ns_read_data,
    input  logic        [              31:0] tenant_read_data,
    input  logic        [              31:0] vec_read_data,
    output logic        [              31:0] read_value
);

  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned VSEL_W = (NUM_QP > 1) ? $clog2(NUM_QP) : 1;
  localparam int unsigned VSEL_SPAN = 2 ** VSEL_W;
  localparam int unsigned PBA_WORDS = (NUM_QP + 31) / 32;

  // Fixed values
  localparam logic [31:0] CAP_LOW_VALUE = 32'h2803_FFFF;
  localparam logic [31:0] CAP_HIGH_VALUE = 32'h0000_0020;
  localparam logic [31:0] VS_VALUE = 32'h0001_0400;
  localparam logic [31:0] FW_VERSION_VALUE = 32'h0001_0000;

  logic [31:0] read_stage_event;
  logic read_stage_oldest_valid;
  logic [PBA_WORDS*32-1:0] pending_words;
  logic [VSEL_SPAN-1:0] msix_mask_span;

  assign pending_words  = (PBA_WORDS * 32)'(msix_pending);
  assign msix_mask_span = VSEL_SPAN'(msix_mask);

  // Start a read once no write is waiting
  fxn_regs_decode #(
      .CFG(CFG)
  ) u_read_decode (
      .addr(ar_addr),
      .privileged(ar_privileged),
      .target(read_target)
  );

  assign read_fire = ar_held && !read_stage && !s_rvalid && !aw_held && !s_awvalid &&
      !((read_target.region == REGION_MSIX) && msix_busy) &&
      !((read_target.region == REGION_DATA) && (move_busy || data_write_pending));
  assign data_read = read_fire && (read_target.region == REGION_DATA);
  assign msix_read = read_fire && (read_target.region == REGION_MSIX);
  assign mailbox_read = read_fire && (read_target.region == REGION_SQE);
  assign event_pop = read_fire && (read_target.region == REGION_FW) &&
      (read_target.offset == OFS_EVT_POP);

  always_ff @(posedge clk) begin
    if (read_fire) begin
      read_stage_target <= read_target;
      read_stage_event <= event_head_valid ? {1'b1, 7'b0, event_head.code, event_head.arg} : '0;
      read_stage_oldest_valid <= mailbox_valid;
    end
  end

  // Select the read data
  always_comb begin
    read_value = '0;
    case (read_stage_target.region)
      REGION_HOST: begin
        case (read_stage_target.offset)
          OFS_CAP_LOW: read_value = CAP_LOW_VALUE;
          OFS_CAP_HIGH: read_value = CAP_HIGH_VALUE;
          OFS_VS: read_value = VS_VALUE;
          OFS_CC: read_value = cc;
          OFS_CSTS: read_value = {28'b0, csts_shst, 1'b0, csts_rdy};
          OFS_AQA: read_value = aqa;
          OFS_ASQ_LOW: read_value = asq[31:0];
          OFS_ASQ_HIGH: read_value = asq[63:32];
          OFS_ACQ_LOW: read_value = acq[31:0];
          OFS_ACQ_HIGH: read_value = acq[63:32];
          default: read_value = '0;
        endcase
      end
      REGION_MSIX: begin
        case (read_stage_target.word[1:0])
          2'd0: read_value = msix_words[0];
          2'd1: read_value = msix_words[1];
          2'd2: read_value = msix_words[2];
          default: read_value = {31'b0, msix_mask_span[read_stage_target.index[VSEL_W-1:0]]};
        endcase
      end
      REGION_PBA: begin
        for (int p = 0; p < PBA_WORDS; p++) begin
          if (read_stage_target.index == INDEX_W'(p)) begin
            read_value = pending_words[p*32+:32];
          end
        end
      end
      REGION_FW: begin
        case (read_stage_target.offset)
          OFS_FW_VERSION: read_value = FW_VERSION_VALUE;
          OFS_CTRL_STATE: read_value = 32'(ctrl_phase);
          OFS_EVT_STATUS: begin
            read_value = {15'b0, mailbox_valid, 7'b0, event_overflow, 3'b0, event_count};
          end
          OFS_IRQ_MASK: read_value = 32'(irq_mask);
          OFS_MOVE_HOST_LOW: read_value = move_host[31:0];
          OFS_MOVE_HOST_HIGH: read_value = move_host[63:32];
          OFS_MOVE_RAM: read_value = 32'(move_ram);
          OFS_MOVE_LEN: read_value = 32'(move_len);
          OFS_MOVE_STATUS: read_value = {move_busy, 14'b0, move_done, 13'b0, move_result};
          OFS_EVT_POP: read_value = read_stage_event;
          OFS_IO_CFG: read_value = 32'(io_mdts);
          OFS_ADMIT_WINDOW: read_value = admit_window;
          OFS_READ_CAP: read_value = 32'(read_cap);
          OFS_COAL_TICK: read_value = 32'(coal_tick);
          OFS_ARB: read_value = arb_word;
          OFS_QCMD_QID: read_value = 32'(qcmd_qid);
          OFS_QCMD_SIZE: read_value = 32'(qcmd_size);
          OFS_QCMD_BASE_LOW: read_value = qcmd_base[31:0];
          OFS_QCMD_BASE_HIGH: read_value = qcmd_base[63:32];
          OFS_QCMD_ATTR: read_value = qcmd_attr;
          OFS_QCMD_STATUS: read_value = {fw_busy, 20'b0, last_op, 4'b0, last_status};
          OFS_ADM_STATUS: begin
            read_value = {mailbox_valid, 6'b0, mailbox_slot, 11'b0, mailbox_count};
          end
          OFS_ADM_CPL_DW0: read_value = adm_cpl_dw0;
          default: read_value = '0;
        endcase
      end
      REGION_SQE: begin
        if (read_stage_oldest_valid) begin
          read_value = mailbox_sqe[read_stage_target.index[3:0]*32+:32];
        end
      end
      REGION_DATA: read_value = data_read_value;
      REGION_NS: read_value = ns_read_data;
      REGION_TENANT: read_value = tenant_read_data;
      REGION_VEC: read_value = vec_read_data;
      default: read_value = '0;
    endcase
  end

endmodule
