// Dataset Management range reader

module fxn_cvs_space_range
  import fxn_pkg::*;
#(
    parameter int unsigned POS_W = 13
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // One range of a kept list, by byte position in its region
    input  logic                     fetch_valid,
    output logic                     fetch_ready,
    input  ns_t                      fetch_ns,
    input  slot_t                    fetch_slot,
    input  logic     [    POS_W-1:0] fetch_pos,
    // End of a list, which keeps, frees or gives back its region
    input  logic                     end_valid,
    output logic                     end_ready,
    input  list_req_t                end_req,
    // Fields of the range read
    output logic                     range_valid,
    output ns_t                      range_ns,
    output lba_t                     range_slba,
    output logic     [         31:0] range_length,
    // List read port
    output logic                     list_req_valid,
    input  logic                     list_req_ready,
    output list_req_t                list_req,
    input  logic                     list_data_valid,
    output logic                     list_data_ready,
    input  logic     [  HDATA_W-1:0] list_data
);

  localparam int unsigned LINE_BYTES_LOG = 6;
  localparam int unsigned RANGE_BYTES = 16;
  localparam int unsigned RANGE_W = 8 * RANGE_BYTES;
  localparam int unsigned LAST_ONE_LINE = LINE_BYTES - RANGE_BYTES;

  typedef enum logic [2:0] {
    READ_IDLE,
    READ_ASK_FIRST,
    READ_ASK_SECOND,
    READ_GET_FIRST,
    READ_GET_SECOND,
    READ_END
  } read_state_e;

  read_state_e state;
  ns_t work_ns;
  slot_t work_slot;
  list_req_t work_end;
  logic [POS_W-1:0] work_pos;
  logic work_two;
  logic [LIST_LINE_W-1:0] work_line;
  logic [HDATA_W-1:0] first_line;
  logic [2*HDATA_W-1:0] window;
  logic [RANGE_W-1:0] entry;
  logic take_fetch;
  logic take_end;
  logic data_take;
  logic emit;

  // Take an end ahead of a fetch, both only while idle
  assign end_ready = (state == READ_IDLE);
  assign fetch_ready = (state == READ_IDLE) && !end_valid;
  assign take_end = end_valid && end_ready;
  assign take_fetch = fetch_valid && fetch_ready;

  // Ask for the line of the range, and the next one when the range runs past it
  assign work_line = LIST_LINE_W'(work_pos >> LINE_BYTES_LOG);

  always_comb begin
    list_req = '0;
    list_req.slot = work_slot;
    list_req.detached = 1'b1;
    list_req.line = work_line;
    list_req.is_end = 1'b0;
    list_req.status = STATUS_SUCCESS;
    list_req_valid = 1'b0;
    case (state)
      READ_ASK_FIRST: list_req_valid = 1'b1;
      READ_ASK_SECOND: begin
        list_req_valid = 1'b1;
        list_req.line = work_line + 1'b1;
      end
      READ_END: begin
        list_req_valid = 1'b1;
        list_req = work_end;
      end
      default: list_req_valid = 1'b0;
    endcase
  end

  assign list_data_ready = (state == READ_GET_FIRST) || (state == READ_GET_SECOND);
  assign data_take = list_data_valid && list_data_ready;
  assign emit = data_take && ((state == READ_GET_SECOND) || !work_two);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= READ_IDLE;
    end else begin
      case (state)
        READ_IDLE: begin
          if (take_end) begin
            state <= READ_END;
          end else if (take_fetch) begin
            state <= READ_ASK_FIRST;
          end
        end
        READ_ASK_FIRST: begin
          if (list_req_ready) begin
            state <= work_two ? READ_ASK_SECOND : READ_GET_FIRST;
          end
        end
        READ_ASK_SECOND: begin
          if (list_req_ready) begin
            state <= READ_GET_FIRST;
          end
        end
        READ_GET_FIRST: begin
          if (data_take) begin
            state <= work_two ? READ_GET_SECOND : READ_IDLE;
          end
        end
        READ_GET_SECOND: begin
          if (data_take) begin
            state <= READ_IDLE;
          end
        end
        default: begin
          if (list_req_ready) begin
            state <= READ_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take_end) begin
      work_end <= end_req;
    end else if (take_fetch) begin
      work_ns   <= fetch_ns;
      work_slot <= fetch_slot;
      work_pos  <= fetch_pos;
      work_two <= (fetch_pos[LINE_BYTES_LOG-1:0] > LINE_BYTES_LOG'(LAST_ONE_LINE));
    end
    if (data_take && (state == READ_GET_FIRST)) begin
      first_line <= list_data;
    end
  end

  // Cut the 16 bytes of the range out of one or two lines
  assign window = (state == READ_GET_SECOND) ? {list_data, first_line} : {list_data, list_data};
  assign entry = RANGE_W'(window >> {work_pos[LINE_BYTES_LOG-1:0], 3'b000});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid <= 1'b0;
    end else begin
      range_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      range_ns <= work_ns;
      range_length <= entry[63:32];
      range_slba <= entry[127:64];
    end
  end

  // Context attributes are hints
  logic unused_attributes;
  assign unused_attributes = ^entry[31:0];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      list_req_valid && !list_req_ready |=> list_req_valid && $stable(
      list_req
  ))
  else $error("fxn_cvs_space_range: list request changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) take_end |-> end_req.is_end)
  else $error("fxn_cvs_space_range: end request that ends nothing");
  assert property (@(posedge clk) disable iff (!rst_n)
      take_fetch |-> fetch_pos[1:0] == '0)
  else $error("fxn_cvs_space_range: range position off a dword");
  assert property (@(posedge clk) disable iff (!rst_n) range_valid |=> !range_valid)
  else $error("fxn_cvs_space_range: two ranges back to back");
`endif

endmodule
