// Register block shared types

package fxn_regs_pkg;

  import fxn_pkg::*;

  localparam int unsigned INDEX_W = 10;
  localparam int unsigned NS_WORDS = 12;
  localparam int unsigned TENANT_WORDS = 4;

  // Host window offsets
  localparam logic [15:0] OFS_CAP_LOW = 16'h0000;
  localparam logic [15:0] OFS_CAP_HIGH = 16'h0004;
  localparam logic [15:0] OFS_VS = 16'h0008;
  localparam logic [15:0] OFS_CC = 16'h0014;
  localparam logic [15:0] OFS_CSTS = 16'h001C;
  localparam logic [15:0] OFS_AQA = 16'h0024;
  localparam logic [15:0] OFS_ASQ_LOW = 16'h0028;
  localparam logic [15:0] OFS_ASQ_HIGH = 16'h002C;
  localparam logic [15:0] OFS_ACQ_LOW = 16'h0030;
  localparam logic [15:0] OFS_ACQ_HIGH = 16'h0034;
  localparam logic [15:0] HOST_WINDOW_END = 16'h4000;

  // Firmware window offsets
  localparam logic [15:0] OFS_FW_VERSION = 16'h0000;
  localparam logic [15:0] OFS_CTRL_STATE = 16'h0004;
  localparam logic [15:0] OFS_EVT_STATUS = 16'h0008;
  localparam logic [15:0] OFS_IRQ_MASK = 16'h000C;
  localparam logic [15:0] OFS_EVT_POP = 16'h0010;
  localparam logic [15:0] OFS_IO_CFG = 16'h0014;
  localparam logic [15:0] OFS_ADMIT_WINDOW = 16'h0018;
  localparam logic [15:0] OFS_READ_CAP = 16'h001C;
  localparam logic [15:0] OFS_COAL_TICK = 16'h0020;
  localparam logic [15:0] OFS_ARB = 16'h0024;
  localparam logic [15:0] OFS_QCMD_QID = 16'h0100;
  localparam logic [15:0] OFS_QCMD_SIZE = 16'h0104;
  localparam logic [15:0] OFS_QCMD_BASE_LOW = 16'h0108;
  localparam logic [15:0] OFS_QCMD_BASE_HIGH = 16'h010C;
  localparam logic [15:0] OFS_QCMD_ATTR = 16'h0110;
  localparam logic [15:0] OFS_QCMD_OP = 16'h0114;
  localparam logic [15:0] OFS_QCMD_STATUS = 16'h0118;
  localparam logic [15:0] OFS_ADM_STATUS = 16'h0200;
  localparam logic [15:0] OFS_ADM_POP = 16'h0204;
  localparam logic [15:0] OFS_ADM_CPL_DW0 = 16'h0208;
  localparam logic [15:0] OFS_ADM_CPL_POST = 16'h020C;
  localparam logic [15:0] OFS_ADM_SQE = 16'h0240;
  localparam logic [15:0] OFS_MOVE_HOST_LOW = 16'h0280;
  localparam logic [15:0] OFS_MOVE_HOST_HIGH = 16'h0284;
  localparam logic [15:0] OFS_MOVE_RAM = 16'h0288;
  localparam logic [15:0] OFS_MOVE_LEN = 16'h028C;
  localparam logic [15:0] OFS_MOVE_CTRL = 16'h0290;
  localparam logic [15:0] OFS_MOVE_STATUS = 16'h0294;
  localparam logic [15:0] OFS_ADM_DATA = 16'h4000;
  localparam logic [15:0] OFS_ADM_DATA_END = 16'h6000;
  localparam logic [15:0] OFS_NS_TABLE = 16'h1000;
  localparam logic [15:0] OFS_TENANT_TABLE = 16'h1800;
  localparam logic [15:0] OFS_VEC_CFG = 16'h2000;

  // Admin data RAM and moves
  localparam int unsigned MOVE_RAM_BYTES = 8192;
  localparam int unsigned MOVE_OFFSET_W = 13;
  localparam int unsigned MOVE_LEN_W = 14;
  localparam int unsigned MOVE_WORD_W = 11;
  localparam int unsigned MOVE_RESULT_W = 3;

  typedef enum logic [MOVE_RESULT_W-1:0] {
    MOVE_DONE = 3'd0,
    MOVE_HOST_ERROR = 3'd1,
    MOVE_RANGE = 3'd2,
    MOVE_ALIGN = 3'd3
  } move_result_e;

  typedef enum logic [3:0] {
    REGION_HOST,
    REGION_HOST_NONE,
    REGION_DOORBELL,
    REGION_MSIX,
    REGION_PBA,
    REGION_DECERR,
    REGION_FW,
    REGION_FW_DENIED,
    REGION_NS,
    REGION_TENANT,
    REGION_VEC,
    REGION_SQE,
    REGION_DATA
  } region_e;

  typedef struct packed {
    region_e region;
    logic [15:0] offset;
    logic [INDEX_W-1:0] index;
    logic [3:0] word;
  } target_t;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe, input logic [31:0] bits);
    logic [31:0] lanes;
    lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    return ((old_value & ~lanes) | (data & lanes)) & bits;
  endfunction

  function automatic logic [1:0] response(input region_e region);
    case (region)
      REGION_DECERR: return AXI_RESP_DECERR;
      REGION_FW_DENIED: return AXI_RESP_SLVERR;
      default: return AXI_RESP_OKAY;
    endcase
  endfunction

endpackage
