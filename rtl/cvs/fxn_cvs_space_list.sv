// Dataset Management list records

module fxn_cvs_space_list
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type CTX_T = cmd_ctx_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Context broadcast
    input  logic                   ctx_valid,
    input  CTX_T                   ctx,
    // Landed range lists, and the start of the check of each kept one
    input  logic                   landed_valid,
    output logic                   landed_ready,
    input  list_landed_t           landed,
    output logic                   start_valid,
    output ns_t                    start_ns,
    output logic      [7:0]        start_ranges_less,
    // Each namespace's command, done with its list
    input  logic      [CFG.num_ns-1:0] give_back,
    output logic      [CFG.num_ns-1:0] given_back,
    // List of each namespace
    output logic      [CFG.num_ns-1:0] list_kept,
    output logic      [CFG.num_ns-1:0] keep_due,
    output slot_t                  list_slot   [CFG.num_ns],
    output logic      [5:0]        list_offset [CFG.num_ns],
    // List ends toward the range reader
    output logic                   end_valid,
    input  logic                   end_ready,
    output list_req_t              end_req
);

  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned NS_IDX_W = (NUM_NS > 1) ? $clog2(NUM_NS) : 1;
  localparam int unsigned SLOT_AW = $clog2(CFG.num_slot);

  typedef logic [NS_IDX_W-1:0] ns_index_t;

  // Namespace and range count of each command, by slot
  typedef struct packed {
    logic [7:0] ranges_less;
    ns_t ns;
  } slot_list_t;

  logic [NUM_NS-1:0] free_due;
  tag_t list_tag[NUM_NS];

  logic landed_stage_valid;
  list_landed_t landed_stage;
  slot_list_t slot_in;
  slot_list_t slot_out;
  ns_t landed_ns;
  ns_index_t landed_index;
  logic landed_ok;

  logic [NUM_NS-1:0] want_end;
  logic [NUM_NS-1:0] end_grant;
  ns_index_t end_pick;
  logic end_any;
  logic end_load;
  list_req_t end_next;

  // Find the namespace and range count of a landed list by its slot
  assign slot_in.ranges_less = ctx.cdw10[7:0];
  assign slot_in.ns = ctx.ns;

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_slot),
      .WIDTH($bits(slot_list_t))
  ) u_slot_ns (
      .clk(clk),
      .write_en(ctx_valid),
      .write_addr(ctx.slot[SLOT_AW-1:0]),
      .write_data(slot_in),
      .read_en(landed_valid),
      .read_addr(landed.slot[SLOT_AW-1:0]),
      .read_data(slot_out)
  );

  assign landed_ns = slot_out.ns;

  // Accept every list, because the splitter steps one per namespace at a time
  assign landed_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_stage_valid <= 1'b0;
    end else begin
      landed_stage_valid <= landed_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (landed_valid) begin
      landed_stage <= landed;
    end
  end

  assign landed_index = ns_index_t'(landed_ns);
  assign landed_ok = (landed_stage.status == STATUS_SUCCESS);

  // Check a kept list at once, before its command's piece is requested
  assign start_valid = landed_stage_valid && landed_ok;
  assign start_ns = landed_ns;
  assign start_ranges_less = slot_out.ranges_less;

  // End lists in round robin over the namespaces
  assign want_end = keep_due | free_due | give_back;

  fxn_lib_rr_arb #(
      .N(NUM_NS)
  ) u_end_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(want_end),
      .advance(end_load),
      .grant(end_grant),
      .grant_index(end_pick),
      .grant_valid(end_any)
  );

  assign end_load = end_any && (!end_valid || end_ready);
  assign given_back = (end_load && !keep_due[end_pick] && !free_due[end_pick]) ? end_grant : '0;

  // Keep a landed list, free a failed one, and give a kept one back when its command is done
  always_comb begin
    end_next = '0;
    end_next.is_end = 1'b1;
    end_next.status = STATUS_SUCCESS;
    end_next.tag = list_tag[end_pick];
    end_next.slot = list_slot[end_pick];
    if (keep_due[end_pick]) begin
      end_next.keep = 1'b1;
    end else if (!free_due[end_pick]) begin
      end_next.detached = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
    end else if (!end_valid || end_ready) begin
      end_valid <= end_any;
    end
  end

  always_ff @(posedge clk) begin
    if (end_load) begin
      end_req <= end_next;
    end
  end

  // Track each namespace's list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_kept <= '0;
      keep_due <= '0;
      free_due <= '0;
      for (int n = 0; n < NUM_NS; n++) begin
        list_tag[n] <= '0;
        list_slot[n] <= '0;
        list_offset[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NUM_NS; n++) begin
        // Keep a landed list at once, so its region leaves the allocator's ring
        if (landed_stage_valid && (landed_index == ns_index_t'(n))) begin
          list_slot[n] <= landed_stage.slot;
          list_tag[n] <= landed_stage.tag;
          list_offset[n] <= landed_stage.offset;
          list_kept[n] <= landed_ok;
          keep_due[n] <= landed_ok;
          free_due[n] <= !landed_ok;
        end

        if (end_load && end_grant[n]) begin
          if (keep_due[n]) begin
            keep_due[n] <= 1'b0;
          end else if (free_due[n]) begin
            free_due[n] <= 1'b0;
          end else begin
            list_kept[n] <= 1'b0;
          end
        end
      end
    end
  end

  logic unused_ctx;
  assign unused_ctx = ^ctx;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      landed_stage_valid |-> !list_kept[landed_index] && !keep_due[landed_index]
      && !free_due[landed_index])
  else $error("fxn_cvs_space_list: second list in namespace %0d", landed_ns);
  assert property (@(posedge clk) disable iff (!rst_n)
      (give_back & (keep_due | ~list_kept)) == '0)
  else $error("fxn_cvs_space_list: list given back that is not kept");
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_ready |=> end_valid && $stable(
      end_req
  ))
  else $error("fxn_cvs_space_list: list end changed while waiting");
`endif

endmodule
