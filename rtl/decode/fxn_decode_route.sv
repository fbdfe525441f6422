// Decode routing and fused hold

module fxn_decode_route
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type SQE_T = sqe_t,
    parameter type CPL_T = cpl_req_t,
    parameter type ADMIN_T = admin_cmd_t,
    parameter type ADM_REQ_T = adm_req_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      ctrl_en,
    input  logic     [CFG.num_qp-1:0] sq_deleting,
    // Checked entries
    input  logic                      in_valid,
    output logic                      in_ready,
    input  SQE_T                      in_entry,
    input  logic                      in_field_fail,
    input  logic                      in_first,
    input  logic                      in_rest_fail,
    input  status_t                   in_rest_status,
    input  logic                      in_atomic_fail,
    input  ADM_REQ_T                  in_adm,
    // Outputs
    output logic                      cpl_valid,
    input  logic                      cpl_ready,
    output CPL_T                      cpl,
    output logic                      admin_valid,
    input  logic                      admin_ready,
    output ADMIN_T                    admin,
    output logic                      adm_valid,
    input  logic                      adm_ready,
    output ADM_REQ_T                  adm,
    output logic     [CFG.num_qp-1:0] fused_held
);

  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned QP_IDX_W = $clog2(NUM_QP);
  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned QP_SPAN = 2 ** QP_IDX_W;

  typedef logic [QP_IDX_W-1:0] qp_index_t;

  typedef struct packed {
    slot_t slot;
    logic [31:0] nsid;
    lba_t slba;
    logic [NLB_W-1:0] nlb;
    logic fail;
    status_t status;
  } held_key_t;

  // Completion owed to the second command of a pair
  typedef enum logic [1:0] {
    PAIR_NONE,
    PAIR_ABORTED,
    PAIR_OWN,
    PAIR_TOO_LARGE
  } pair_outcome_e;

  // Generic Atomic Write Unit Exceeded
  localparam logic [7:0] SC_ATOMIC_UNIT = 8'h14;

  localparam status_t STATUS_MISSING_FUSED = make_status(SCT_GENERIC, SC_ABORT_MISSING_FUSED, 1'b0);
  localparam status_t STATUS_FAILED_FUSED = make_status(SCT_GENERIC, SC_ABORT_FAILED_FUSED, 1'b0);
  localparam status_t STATUS_INVALID_FIELD = make_status(SCT_GENERIC, SC_INVALID_FIELD, 1'b1);
  localparam status_t STATUS_ATOMIC_UNIT = make_status(SCT_GENERIC, SC_ATOMIC_UNIT, 1'b1);

  typedef enum logic {
    DROP_IDLE,
    DROP_READY
  } drop_state_e;

  // Route stage
  logic running;
  logic route_valid;
  SQE_T route_entry;
  logic route_field_fail;
  logic route_first;
  logic route_rest_fail;
  status_t route_rest_status;
  logic route_atomic_fail;
  ADM_REQ_T route_adm;
  pair_outcome_e route_pair;
  pair_outcome_e pair_next;
  ADM_REQ_T pair_adm;
  logic accept;
  logic unused_fields;

  // Fields of the entry in the route stage
  qp_index_t route_qp;
  logic route_io;
  logic [7:0] route_opcode;
  logic [1:0] route_fuse;
  logic [31:0] route_nsid;
  lba_t route_slba;
  logic [NLB_W-1:0] route_nlb;
  logic route_held;
  logic route_deleting;
  logic pair_match;
  held_key_t held_key;

  // Held first commands
  logic key_write_en;
  held_key_t key_write_data;
  held_key_t key_read_data;
  logic key_bypass_valid;
  held_key_t key_bypass_data;
  logic [NUM_QP-1:0] held_set;
  logic [NUM_QP-1:0] held_clear;
  logic [QP_SPAN-1:0] held_bits;
  logic [QP_SPAN-1:0] deleting_bits;

  // Decisions
  logic resolve_step;
  logic route_done;
  logic route_cpl_push;
  CPL_T route_cpl;
  logic route_admin_push;
  logic route_adm_push;
  ADM_REQ_T route_adm_data;
  logic route_hold;
  logic resolve_clear;

  // Drop of held firsts on deletion or controller reset
  drop_state_e drop_state;
  logic [NUM_QP-1:0] drop_candidates;
  qp_index_t drop_pick;
  qp_index_t drop_qp;
  slot_t drop_slot;
  logic drop_blocked;
  logic drop_push;

  // Output FIFOs
  logic cpl_push;
  CPL_T cpl_push_data;
  logic cpl_in_ready;
  logic admin_in_ready;
  logic adm_in_ready;
  ADMIN_T admin_push_data;
  logic [$clog2(CPL_DEPTH+1)-1:0] cpl_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] admin_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] adm_count;

  function automatic qp_index_t qp_of(input qid_t qid);
    return (qid < qid_t'(NUM_QP)) ? QP_IDX_W'(qid) : '0;
  endfunction

  function automatic CPL_T make_cpl(input slot_t slot, input status_t status);
    CPL_T request;
    request = '0;
    request.slot = slot;
    request.status = status;
    request.dw0 = '0;
    return request;
  endfunction

  // Hold ready low through reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign in_ready = running && (!route_valid || route_done);
  assign accept   = in_valid && in_ready;

  // Load the route stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_valid <= 1'b0;
      route_pair  <= PAIR_NONE;
    end else begin
      if (in_ready) begin
        route_valid <= in_valid;
        route_pair  <= PAIR_NONE;
      end else if (resolve_clear) begin
        route_pair <= pair_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      route_entry <= in_entry;
      route_field_fail <= in_field_fail;
      route_first <= in_first;
      route_rest_fail <= in_rest_fail;
      route_rest_status <= in_rest_status;
      route_atomic_fail <= in_atomic_fail;
      route_adm <= in_adm;
    end
  end

  assign unused_fields = ^{route_entry.index, route_entry.tenant, route_entry.cqid};
  assign route_qp = qp_of(route_entry.qid);
  assign route_io = (route_entry.qid != '0);
  assign route_opcode = route_entry.sqe[7:0];
  assign route_fuse = route_entry.sqe[9:8];
  assign route_nsid = route_entry.sqe[63:32];
  assign route_slba = route_entry.sqe[383:320];
  assign route_nlb = route_entry.sqe[399:384];
  // Pad the per-SQ vectors to a power of two so every index reads a defined bit
  assign held_bits = QP_SPAN'(fused_held);
  assign deleting_bits = QP_SPAN'(sq_deleting);
  assign route_held = route_io && held_bits[route_qp];
  assign route_deleting = deleting_bits[route_qp];

  // Read the held first of the next entry's SQ, bypassing a write in the same cycle
  assign key_write_en = route_hold;
  assign key_write_data = '{
          slot: route_entry.slot,
          nsid: route_nsid,
          slba: route_slba,
          nlb: route_nlb,
          fail: route_rest_fail,
          status: route_rest_status
      };

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH($bits(held_key_t))
  ) u_key_ram (
      .clk(clk),
      .write_en(key_write_en),
      .write_addr(route_qp),
      .write_data(key_write_data),
      .read_en(accept),
      .read_addr(qp_of(in_entry.qid)),
      .read_data(key_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_bypass_valid <= 1'b0;
    end else if (accept) begin
      key_bypass_valid <= key_write_en && (route_qp == qp_of(in_entry.qid));
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      key_bypass_data <= key_write_data;
    end
  end

  assign held_key = key_bypass_valid ? key_bypass_data : key_read_data;
  assign pair_match = (route_fuse == FUSE_SECOND) && (route_opcode == OPC_WRITE) &&
      (held_key.nsid == route_nsid) && (held_key.slba == route_slba) && (held_key.nlb == route_nlb);

  // Send a formed pair to admission as one command, Compare first
  always_comb begin
    pair_adm = route_adm;
    pair_adm.slot = held_key.slot;
    pair_adm.second_slot = route_entry.slot;
    pair_adm.fused = 1'b1;
  end

  // Resolve a held first before the entry itself, then route the entry
  assign resolve_step = route_valid && route_held;

  always_comb begin
    route_cpl_push = 1'b0;
    route_cpl = make_cpl(route_entry.slot, STATUS_SUCCESS);
    route_admin_push = 1'b0;
    route_adm_push = 1'b0;
    route_adm_data = route_adm;
    route_hold = 1'b0;
    route_done = 1'b0;
    resolve_clear = 1'b0;
    pair_next = PAIR_NONE;
    if (resolve_step) begin
      route_cpl_push = 1'b1;
      resolve_clear  = cpl_in_ready;
      if (!pair_match) begin
        route_cpl = make_cpl(held_key.slot, STATUS_MISSING_FUSED);
      end else if (held_key.fail) begin
        route_cpl = make_cpl(held_key.slot, held_key.status);
        pair_next = PAIR_ABORTED;
      end else if (route_field_fail || route_rest_fail) begin
        route_cpl = make_cpl(held_key.slot, STATUS_FAILED_FUSED);
        pair_next = PAIR_OWN;
      end else if (route_atomic_fail) begin
        route_cpl = make_cpl(held_key.slot, STATUS_ATOMIC_UNIT);
        pair_next = PAIR_TOO_LARGE;
      end else begin
        route_cpl_push = 1'b0;
        route_adm_push = adm_in_ready;
        route_adm_data = pair_adm;
        route_done = adm_in_ready;
        resolve_clear = adm_in_ready;
      end
    end else if (route_valid) begin
      if (!route_io) begin
        route_admin_push = admin_in_ready;
        route_done = admin_in_ready;
      end else if (route_pair == PAIR_ABORTED) begin
        route_cpl_push = 1'b1;
        route_cpl = make_cpl(route_entry.slot, STATUS_FAILED_FUSED);
      end else if (route_pair == PAIR_TOO_LARGE) begin
        route_cpl_push = 1'b1;
        route_cpl = make_cpl(route_entry.slot, STATUS_ATOMIC_UNIT);
      end else if (route_pair == PAIR_OWN) begin
        route_cpl_push = 1'b1;
        route_cpl =
            make_cpl(route_entry.slot, route_field_fail ? STATUS_INVALID_FIELD : route_rest_status);
      end else if (route_field_fail) begin
        route_cpl_push = 1'b1;
        route_cpl = make_cpl(route_entry.slot, STATUS_INVALID_FIELD);
      end else if (route_fuse == FUSE_SECOND) begin
        route_cpl_push = 1'b1;
        route_cpl = make_cpl(route_entry.slot, STATUS_MISSING_FUSED);
      end else if (route_first) begin
        if (route_entry.at_tail || !ctrl_en || route_deleting) begin
          route_cpl_push = 1'b1;
          route_cpl = make_cpl(route_entry.slot, STATUS_MISSING_FUSED);
        end else begin
          route_hold = 1'b1;
          route_done = 1'b1;
        end
      end else if (route_rest_fail) begin
        route_cpl_push = 1'b1;
        route_cpl = make_cpl(route_entry.slot, route_rest_status);
      end else begin
        route_adm_push = adm_in_ready;
        route_done = adm_in_ready;
      end
      if (route_cpl_push) begin
        route_done = cpl_in_ready;
      end
    end
  end

  // Pick a held first whose SQ is deleting, or any on controller reset
  assign drop_candidates = fused_held & (ctrl_en ? sq_deleting : '1);

  always_comb begin
    drop_pick = '0;
    for (int q = NUM_QP - 1; q >= 0; q--) begin
      if (drop_candidates[q]) begin
        drop_pick = qp_index_t'(q);
      end
    end
  end

  // Leave a held first to the route stage while an entry of its SQ sits there
  assign drop_blocked = route_valid && (route_qp == drop_qp);
  assign drop_push = (drop_state == DROP_READY) && !drop_blocked && held_bits[drop_qp] &&
      !route_cpl_push && cpl_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_state <= DROP_IDLE;
      drop_qp <= '0;
    end else begin
      case (drop_state)
        DROP_IDLE: begin
          if ((drop_candidates != '0) && !(route_valid && (route_qp == drop_pick))) begin
            drop_qp <= drop_pick;
            drop_state <= DROP_READY;
          end
        end
        default: begin
          if (drop_push || drop_blocked || !held_bits[drop_qp]) begin
            drop_state <= DROP_IDLE;
          end
        end
      endcase
    end
  end

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(SLOT_W)
  ) u_slot_ram (
      .clk(clk),
      .write_en(key_write_en),
      .write_addr(route_qp),
      .write_data(route_entry.slot),
      .read_en(drop_state == DROP_IDLE),
      .read_addr(drop_pick),
      .read_data(drop_slot)
  );

  // Set and clear the per-SQ hold
  always_comb begin
    held_set   = '0;
    held_clear = '0;
    if (route_hold) begin
      held_set[route_qp] = 1'b1;
    end
    if (resolve_clear) begin
      held_clear[route_qp] = 1'b1;
    end
    if (drop_push) begin
      held_clear[drop_qp] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fused_held <= '0;
    end else begin
      fused_held <= (fused_held & ~held_clear) | held_set;
    end
  end

  // Queue outputs
  assign cpl_push = route_cpl_push || drop_push;
  assign cpl_push_data = route_cpl_push ? route_cpl : make_cpl(drop_slot, STATUS_MISSING_FUSED);

  fxn_lib_fifo #(
      .T(CPL_T),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpl_push),
      .in_ready(cpl_in_ready),
      .in_data(cpl_push_data),
      .out_valid(cpl_valid),
      .out_ready(cpl_ready),
      .out_data(cpl),
      .count(cpl_count)
  );

  always_comb begin
    admin_push_data = '0;
    admin_push_data.slot = route_entry.slot;
    admin_push_data.sqe = route_entry.sqe;
  end

  fxn_lib_fifo #(
      .T(ADMIN_T),
      .DEPTH(OUT_DEPTH)
  ) u_admin_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(route_admin_push),
      .in_ready(admin_in_ready),
      .in_data(admin_push_data),
      .out_valid(admin_valid),
      .out_ready(admin_ready),
      .out_data(admin),
      .count(admin_count)
  );

  fxn_lib_fifo #(
      .T(ADM_REQ_T),
      .DEPTH(OUT_DEPTH)
  ) u_adm_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(route_adm_push),
      .in_ready(adm_in_ready),
      .in_data(route_adm_data),
      .out_valid(adm_valid),
      .out_ready(adm_ready),
      .out_data(adm),
      .count(adm_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !fused_held[0])
  else $error("fxn_decode_route: admin SQ holds a fused command");
  assert property (@(posedge clk) disable iff (!rst_n) (held_set & fused_held) == '0)
  else $error("fxn_decode_route: second hold on one SQ");
  assert property (@(posedge clk) disable iff (!rst_n) (held_set & held_clear) == '0)
  else $error("fxn_decode_route: hold set and cleared together");
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve_clear && drop_push |-> drop_qp != route_qp)
  else $error("fxn_decode_route: held first completed twice");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {route_cpl_push, route_admin_push, route_adm_push, route_hold}
  ))
  else $error("fxn_decode_route: entry routed twice");
  assert property (@(posedge clk) disable iff (!rst_n) route_valid |-> !$isunknown(route_entry.qid))
  else $error("fxn_decode_route: unknown SQ in route stage");
  assert property (@(posedge clk) disable iff (!rst_n) cpl_count <= $bits(cpl_count)'(CPL_DEPTH))
  else $error("fxn_decode_route: completion FIFO past depth");
  assert property (@(posedge clk) disable iff (!rst_n) admin_count <= $bits(
      admin_count
  )'(OUT_DEPTH) && adm_count <= $bits(
      adm_count
  )'(OUT_DEPTH))
  else $error("fxn_decode_route: output FIFO past depth");
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl
  ))
  else $error("fxn_decode_route: completion changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_valid && !adm_ready |=> adm_valid && $stable(
      adm
  ))
  else $error("fxn_decode_route: admission request changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n)
      admin_valid && !admin_ready |=> admin_valid && $stable(
      admin
  ))
  else $error("fxn_decode_route: admin entry changed under backpressure");
`endif

endmodule
