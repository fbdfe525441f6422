// Media command lists by tenant

module fxn_media_queue
  import fxn_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type MED_CMD_T = med_cmd_t,
    parameter int unsigned GO_DEPTH = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  ns_cfg_t                              ns_cfg    [    CFG.num_ns],
    input  tenant_cfg_t                          tenant_cfg[CFG.num_tenant],
    input  logic                                 open,
    // Media commands from the tracker
    input  logic                                 cmd_valid,
    output logic                                 cmd_ready,
    input  MED_CMD_T                             cmd,
    // Chosen commands toward the request register
    output logic                                 out_valid,
    input  logic                                 out_ready,
    output MED_CMD_T                             out_cmd,
    // Write order queue toward the data mover
    input  logic        [$clog2(GO_DEPTH+1)-1:0] go_count,
    input  logic                                 write_fire,
    // Responses taken at the port
    input  logic                                 rsp_take,
    input  tag_t                                 rsp_tag
);

  localparam int unsigned NUM_TAG = CFG.num_tag;
  localparam int unsigned NUM_TENANT = CFG.num_tenant;
  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);
  localparam int unsigned TENANT_IDX_W = (NUM_TENANT > 1) ? $clog2(NUM_TENANT) : 1;
  localparam int unsigned NS_IDX_W = (CFG.num_ns > 1) ? $clog2(CFG.num_ns) : 1;
  localparam int unsigned LEN_W = $clog2(NUM_TAG + 1);
  // Costs in 512-byte units, at most one 64 KiB piece
  localparam int unsigned COST_W = 8;
  localparam int unsigned MAX_COST = 128;
  localparam int unsigned CAP_W = 12;
  localparam int unsigned OWED_W = CAP_W + 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned GO_COUNT_W = $clog2(GO_DEPTH + 1);

  typedef logic [COST_W-1:0] cost_t;
  typedef logic [OWED_W-1:0] owed_t;

  typedef struct packed {
    tag_t  tag;
    cost_t cost;
    logic  write;
  } link_t;

  typedef struct packed {
    tenant_t tenant;
    cost_t   cost;
  } sent_t;

  // Intake register
  logic in_valid;
  MED_CMD_T in_cmd;
  cost_t in_cost;
  logic in_write;
  logic [16:0] cmd_blocks;
  logic cmd_4k;
  logic cmd_data;
  logic [19:0] cmd_units;
  logic [TENANT_IDX_W-1:0] in_tenant;

  // Lists
  logic [LEN_W-1:0] length[NUM_TENANT];
  tag_t head_tag[NUM_TENANT];
  tag_t tail_tag[NUM_TENANT];
  logic [NUM_TENANT-1:0] head_valid;
  cost_t head_cost[NUM_TENANT];
  logic [NUM_TENANT-1:0] head_write;
  owed_t owed[NUM_TENANT];
  logic [NUM_TENANT-1:0] fit;
  logic [NUM_TENANT-1:0] last_pick;

  // Pick
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_in_ready;
  logic [2:0] out_claimed;
  logic pick_allowed;
  logic [GO_COUNT_W:0] writes_pending;
  logic write_ok;
  logic [NUM_TENANT-1:0] eligible;
  logic [NUM_TENANT-1:0] grant;
  logic [TENANT_IDX_W-1:0] grant_index;
  logic grant_valid;
  logic [TENANT_IDX_W-1:0] pick_tenant;
  tag_t pick_tag;
  cost_t pick_cost;
  logic pick_write;
  logic pick_next;
  logic push_bypass;
  logic push_link;

  // Read and load stages
  logic read_valid;
  tag_t read_tag;
  cost_t read_cost;
  logic read_next;
  logic [TENANT_IDX_W-1:0] read_tenant;
  logic data_valid;
  logic load_valid;
  logic [TENANT_IDX_W-1:0] load_tenant;
  MED_CMD_T data_cmd;
  link_t link_in;
  link_t link_out;
  sent_t sent_in;
  sent_t sent_out;
  logic drop_valid;

  // Cost of a command in 512-byte units, zero without data on a stream
  assign cmd_blocks = 17'(cmd.nlb) + 17'd1;
  assign cmd_4k = ns_cfg[NS_IDX_W'(cmd.ns)].lba_4k;
  assign cmd_data = (cmd.op != POP_FLUSH) && (cmd.op != POP_WRITE_ZEROES)
      && (cmd.op != POP_WRITE_UNCORR) && (cmd.op != POP_DEALLOCATE);
  assign cmd_units = cmd_4k ? {cmd_blocks, 3'b000} : 20'(cmd_blocks);

  assign cmd_ready = open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= cmd_valid && cmd_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready) begin
      in_cmd   <= cmd;
      in_cost  <= cmd_data ? COST_W'(cmd_units) : '0;
      in_write <= (cmd.op == POP_WRITE);
    end
  end

  assign in_tenant = TENANT_IDX_W'(in_cmd.tenant);

  // Keep every command by tag
  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(MED_CMD_T))
  ) u_cmd (
      .clk(clk),
      .write_en(in_valid),
      .write_addr(TAG_IDX_W'(in_cmd.tag)),
      .write_data(in_cmd),
      .read_en(read_valid),
      .read_addr(TAG_IDX_W'(read_tag)),
      .read_data(data_cmd)
  );

  // Link a command behind its tenant's tail, or make it the head of an empty list. The successor
  // of a head picked in the same cycle is read a cycle later, so it sees this link.
  assign push_bypass = in_valid && (length[in_tenant] == '0);
  assign push_link = in_valid && !push_bypass;

  assign link_in.tag = in_cmd.tag;
  assign link_in.cost = in_cost;
  assign link_in.write = in_write;

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(link_t))
  ) u_next (
      .clk(clk),
      .write_en(push_link),
      .write_addr(TAG_IDX_W'(tail_tag[in_tenant])),
      .write_data(link_in),
      .read_en(read_valid && read_next),
      .read_addr(TAG_IDX_W'(read_tag)),
      .read_data(link_out)
  );

  // Fit each tenant's head against its cap, one cycle ahead of the pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit <= '0;
    end else begin
      for (int t = 0; t < NUM_TENANT; t++) begin
        fit[t] <= head_valid[t] && ((owed[t] == '0) || ((OWED_W + 1)'(owed[t])
            + (OWED_W + 1)'(head_cost[t]) <= (OWED_W + 1)'(tenant_cfg[t].media_cap[20:9])));
      end
    end
  end

  // Pick one tenant while the output queue and the write order have room
  assign out_claimed = 3'(out_count) + 3'(read_valid) + 3'(data_valid);
  assign pick_allowed = open && (out_claimed < 3'(OUT_DEPTH));
  assign write_ok = (writes_pending + (GO_COUNT_W + 1)'(go_count)) < (GO_COUNT_W + 1)'(GO_DEPTH);
  assign eligible = fit & ~last_pick & (~head_write | {NUM_TENANT{write_ok}})
      & {NUM_TENANT{pick_allowed}};

  fxn_lib_rr_arb #(
      .N(NUM_TENANT)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible),
      .advance(1'b1),
      .grant(grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign pick_tenant = grant_index;
  assign pick_tag = head_tag[pick_tenant];
  assign pick_cost = head_cost[pick_tenant];
  assign pick_write = head_write[pick_tenant];
  assign pick_next = (length[pick_tenant] > LEN_W'(1)) || (in_valid && (in_tenant == pick_tenant));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick <= '0;
      writes_pending <= '0;
    end else begin
      last_pick <= grant;
      if ((grant_valid && pick_write) != write_fire) begin
        writes_pending <= write_fire ? writes_pending - 1'b1 : writes_pending + 1'b1;
      end
    end
  end

  // Update the lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= '0;
      for (int t = 0; t < NUM_TENANT; t++) begin
        length[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANT; t++) begin
        if (in_valid && (in_tenant == TENANT_IDX_W'(t)) && !grant[t]) begin
          length[t] <= length[t] + 1'b1;
        end else if (!(in_valid && (in_tenant == TENANT_IDX_W'(t))) && grant[t]) begin
          length[t] <= length[t] - 1'b1;
        end
        if (push_bypass && (in_tenant == TENANT_IDX_W'(t))) begin
          head_valid[t] <= 1'b1;
        end else if (load_valid && (load_tenant == TENANT_IDX_W'(t))) begin
          head_valid[t] <= 1'b1;
        end else if (grant[t]) begin
          head_valid[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TENANT; t++) begin
      if (push_bypass && (in_tenant == TENANT_IDX_W'(t))) begin
        head_tag[t]   <= in_cmd.tag;
        head_cost[t]  <= in_cost;
        head_write[t] <= in_write;
      end else if (load_valid && (load_tenant == TENANT_IDX_W'(t))) begin
        head_tag[t]   <= link_out.tag;
        head_cost[t]  <= link_out.cost;
        head_write[t] <= link_out.write;
      end
      if (in_valid && (in_tenant == TENANT_IDX_W'(t))) begin
        tail_tag[t] <= in_cmd.tag;
      end
    end
  end

  // Read the chosen command and its successor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      data_valid <= 1'b0;
      load_valid <= 1'b0;
    end else begin
      read_valid <= grant_valid;
      data_valid <= read_valid;
      load_valid <= read_valid && read_next;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      read_tag <= pick_tag;
      read_cost <= pick_cost;
      read_next <= pick_next;
      read_tenant <= pick_tenant;
    end
    if (read_valid) begin
      load_tenant <= read_tenant;
    end
  end

  // Count each tenant's outstanding units from the pick to the response
  assign sent_in.tenant = tenant_t'(read_tenant);
  assign sent_in.cost   = read_cost;

  fxn_lib_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(sent_t))
  ) u_sent (
      .clk(clk),
      .write_en(read_valid),
      .write_addr(TAG_IDX_W'(read_tag)),
      .write_data(sent_in),
      .read_en(rsp_take),
      .read_addr(TAG_IDX_W'(rsp_tag)),
      .read_data(sent_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
    end else begin
      drop_valid <= rsp_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TENANT; t++) begin
        owed[t] <= '0;
      end
    end else begin
      for (int t = 0; t < NUM_TENANT; t++) begin
        owed[t] <= owed[t] + (grant[t] ? OWED_W'(head_cost[t]) : '0)
            - ((drop_valid && (TENANT_IDX_W'(sent_out.tenant) == TENANT_IDX_W'(t)))
            ? OWED_W'(sent_out.cost) : '0);
      end
    end
  end

  // Queue chosen commands in front of the request register
  fxn_lib_fifo #(
      .T(MED_CMD_T),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_valid),
      .in_ready(out_in_ready),
      .in_data(data_cmd),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_cmd),
      .count(out_count)
  );

`ifndef SYNTHESIS
  logic [NUM_TAG-1:0] queued;
  logic [20:0] cap_last[NUM_TENANT];

  // Keep the caps that the fit bits saw
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TENANT; t++) begin
      cap_last[t] <= tenant_cfg[t].media_cap;
    end
  end
  logic [$clog2(NUM_TENANT+1)-1:0] passed[NUM_TENANT];

  // Follow each tag from intake to response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      if (rsp_take) begin
        queued[TAG_IDX_W'(rsp_tag)] <= 1'b0;
      end
      if (cmd_valid && cmd_ready) begin
        queued[TAG_IDX_W'(cmd.tag)] <= 1'b1;
      end
    end
  end

  // Count how often an eligible tenant is passed over
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TENANT; t++) begin
        passed[t] <= '0;
      end
    end else if (grant_valid) begin
      for (int t = 0; t < NUM_TENANT; t++) begin
        if (grant[t] || !eligible[t]) begin
          passed[t] <= '0;
        end else begin
          passed[t] <= passed[t] + 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready |-> !queued[TAG_IDX_W'(cmd.tag)])
  else $error("fxn_media_queue: tag %0d queued while still in use", cmd.tag);
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> out_in_ready)
  else $error("fxn_media_queue: output queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> head_valid[pick_tenant])
  else $error("fxn_media_queue: pick of a tenant without a head");
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> (owed[pick_tenant] == '0) || ((OWED_W + 1)'(owed[pick_tenant])
      + (OWED_W + 1)'(pick_cost) <= (OWED_W + 1)'(cap_last[pick_tenant][20:9])))
  else $error("fxn_media_queue: tenant %0d picked past its MEDIA_CAP", pick_tenant);
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> owed[TENANT_IDX_W'(sent_out.tenant)] >= OWED_W'(sent_out.cost))
  else $error("fxn_media_queue: outstanding count below zero");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready && cmd_data |-> cmd_units <= 20'(MAX_COST))
  else $error("fxn_media_queue: media command with more than 64 KiB of data");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready |-> 32'(cmd.tenant) < NUM_TENANT)
  else $error("fxn_media_queue: command of a tenant past the configured number");
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> writes_pending != '0)
  else $error("fxn_media_queue: write sent without a pick");
  assert property (@(posedge clk) disable iff (!rst_n)
      writes_pending + (GO_COUNT_W + 1)'(go_count) <= (GO_COUNT_W + 1)'(GO_DEPTH))
  else $error("fxn_media_queue: more writes picked than the write order holds");
  for (genvar t = 0; t < NUM_TENANT; t++) begin : g_progress
    assert property (@(posedge clk) disable iff (!rst_n) 32'(passed[t]) < NUM_TENANT)
    else $error("fxn_media_queue: tenant %0d passed over by every other tenant", t);
    assert property (@(posedge clk) disable iff (!rst_n)
        (length[t] != '0) && !head_valid[t] |-> ##[1:3] head_valid[t])
    else $error("fxn_media_queue: head of tenant %0d not loaded", t);
  end
`endif

endmodule
