// Buffer credit lists and pick

module fxn_dmov_credit
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    parameter type RECORD_T = dmov_piece_t,
    localparam int unsigned COUNT_W = $clog2(CFG.buf_lines) - 2,
    localparam int unsigned RING_W = COUNT_W + 1,
    localparam int unsigned NCHUNK_W = DMOV_NCHUNK_W,
    localparam int unsigned TURN_W = 4,
    localparam int unsigned CMP_W = NCHUNK_W + RING_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  tenant_cfg_t                      tenant_cfg    [CFG.num_tenant],
    // Sized pieces, with their turns less one
    input  logic                             append_valid,
    input  tag_t                             append_tag,
    input  tenant_t                          append_tenant,
    input  logic        [      NCHUNK_W-1:0] append_need,
    input  logic        [        TURN_W-1:0] append_turns,
    input  logic                             append_copy,
    input  dmov_charge_t                     append_charge,
    input  RECORD_T                          append_record,
    // Landing events of host-data pieces, as they leave host-in
    input  logic                             land_done_valid,
    input  tag_t                             land_done_tag,
    // Counters as they stand in the next cycle
    input  logic        [       COUNT_W-1:0] free_next,
    input  logic        [        RING_W-1:0] ring_free_next,
    input  logic        [       COUNT_W-1:0] used_next     [CFG.num_tenant],
    input  logic        [       COUNT_W-1:0] kept_next     [CFG.num_tenant],
    // Room behind the grant
    input  logic                             sink_room,
    input  logic                             copy_room,
    input  logic                             credit_room,
    // Pick, counted by the allocator in the same cycle
    output logic                             pick_valid,
    output tenant_t                          pick_tenant,
    output logic        [      NCHUNK_W-1:0] pick_need,
    // Granted piece, two cycles after its pick
    output logic                             grant_valid,
    output RECORD_T                          grant_record,
    // Tenants whose lists hold back their admissions
    output logic        [CFG.num_tenant-1:0] backlog
);

  localparam int unsigned NUM_TENANT = CFG.num_tenant;
  localparam int unsigned TENANT_AW = (NUM_TENANT > 1) ? $clog2(NUM_TENANT) : 1;
  localparam int unsigned TAG_AW = $clog2(CFG.num_tag);
  localparam int unsigned LIST_W = TAG_AW + 1;
  // A tenant with this many pieces waiting gets no more admitted, so its waiting pieces can't
  // fill the shared admission window
  localparam int unsigned HOLD_PIECES = 2;
  localparam int unsigned LANDING_CAP = DMOV_LANDING_CAP;
  localparam int unsigned LAND_W = DMOV_CHARGE_W + 1;

  // Successor of a piece in its list, with the fields its pick needs
  typedef struct packed {
    logic [TAG_AW-1:0]   tag;
    logic [NCHUNK_W-1:0] need;
    logic [TURN_W-1:0]   turns;
    logic                copy;
    dmov_charge_t        charge;
  } next_t;

  // Charge of a piece by tag, until its landing event
  typedef struct packed {
    logic [TENANT_AW-1:0] tenant;
    dmov_charge_t         charge;
  } charge_rec_t;

  logic [LIST_W-1:0] list_count[NUM_TENANT];
  logic [LIST_W-1:0] list_count_next[NUM_TENANT];
  logic [TAG_AW-1:0] head_tag[NUM_TENANT];
  logic [TAG_AW-1:0] tail_tag[NUM_TENANT];
  logic [NUM_TENANT-1:0] head_ok;
  logic [NCHUNK_W-1:0] head_need[NUM_TENANT];
  logic [TURN_W-1:0] head_turns[NUM_TENANT];
  logic [NUM_TENANT-1:0] head_copy;

  logic [NUM_TENANT-1:0] head_ok_next;
  logic [NCHUNK_W-1:0] head_need_next[NUM_TENANT];
  dmov_charge_t head_charge[NUM_TENANT];
  dmov_charge_t head_charge_next[NUM_TENANT];

  logic [LAND_W-1:0] land_count[NUM_TENANT];
  logic [LAND_W:0] land_held[NUM_TENANT];
  dmov_charge_t last_charge[NUM_TENANT];
  logic [NUM_TENANT-1:0] land_stay;
  logic [NUM_TENANT-1:0] land_picked;
  logic [NUM_TENANT-1:0] land_ok;
  charge_rec_t charge_write;
  charge_rec_t charge_read;
  logic release_valid;

  logic [NUM_TENANT-1:0] fit;
  logic [NUM_TENANT-1:0] starved;
  logic [NUM_TENANT-1:0] holds;
  logic [NUM_TENANT-1:0] served;
  logic [TURN_W-1:0] debt[NUM_TENANT];

  logic reserve_valid;
  logic [TENANT_AW-1:0] reserve_tenant;
  logic [NCHUNK_W-1:0] reserve_need;
  logic [CMP_W-1:0] free_less_reserve;
  logic [CMP_W-1:0] ring_less_reserve;
  logic [NUM_TENANT-1:0] reserve_grant;
  logic [TENANT_AW-1:0] reserve_index;
  logic reserve_any;
  logic reserve_release;
  logic reserve_take;

  logic gate;
  logic copy_ok;
  logic [1:0] copy_recent;
  logic [NUM_TENANT-1:0] ready;
  logic [NUM_TENANT-1:0] fresh;
  logic [NUM_TENANT-1:0] renew;
  logic [NUM_TENANT-1:0] loading;
  logic waiting_turn;
  logic [NUM_TENANT-1:0] request;
  logic [NUM_TENANT-1:0] pick_grant;
  logic [TENANT_AW-1:0] pick_index;
  logic pick_any;
  logic new_round;
  logic [TAG_AW-1:0] pick_tag;
  logic pick_load;

  logic read_valid;
  logic [TAG_AW-1:0] read_tag;
  logic [TENANT_AW-1:0] read_tenant;
  logic read_load;
  logic load_valid;
  logic [TENANT_AW-1:0] load_tenant;
  next_t next_read;
  logic next_write_en;
  logic [TAG_AW-1:0] next_write_addr;
  next_t next_write_data;
  logic [TENANT_AW-1:0] append_index;

  assign append_index = append_tenant[TENANT_AW-1:0];

  // Keep each sized piece by tag
  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH($bits(RECORD_T))
  ) u_records (
      .clk(clk),
      .write_en(append_valid),
      .write_addr(append_tag[TAG_AW-1:0]),
      .write_data(append_record),
      .read_en(read_valid),
      .read_addr(read_tag),
      .read_data(grant_record)
  );

  // Link a piece behind its tenant's tail
  assign next_write_en = append_valid && (list_count[append_index] != '0);
  assign next_write_addr = tail_tag[append_index];
  assign next_write_data.tag = append_tag[TAG_AW-1:0];
  assign next_write_data.need = append_need;
  assign next_write_data.turns = append_turns;
  assign next_write_data.copy = append_copy;
  assign next_write_data.charge = append_charge;

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH($bits(next_t))
  ) u_next (
      .clk(clk),
      .write_en(next_write_en),
      .write_addr(next_write_addr),
      .write_data(next_write_data),
      .read_en(read_valid),
      .read_addr(read_tag),
      .read_data(next_read)
  );

  // Offer the tenants whose head fits
  assign copy_ok = copy_room && (copy_recent == '0);
  assign gate = sink_room && credit_room;

  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      ready[tenant] = fit[tenant] && (!head_copy[tenant] || copy_ok);
      fresh[tenant] = ready[tenant] && !served[tenant] && (debt[tenant] == '0);
      renew[tenant] = ready[tenant] && (debt[tenant] <= TURN_W'(1));
      loading[tenant] = (list_count[tenant] != '0) && !head_ok[tenant];
    end
  end

  // Start the next round in the cycle the current one runs dry. A tenant whose next head is still
  // being read keeps the round open, and debt is paid without a grant only while no head is being
  // read, or a tenant granted every three cycles would see the rounds pass in between.
  assign waiting_turn = ((loading & ~served) != '0);
  assign new_round = gate && (fresh == '0) && !waiting_turn &&
      ((renew != '0) || ((ready != '0) && (loading == '0)));
  assign request = gate ? ((fresh != '0) ? fresh : (new_round ? renew : '0)) : '0;

  fxn_lib_rr_arb #(
      .N(NUM_TENANT)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(1'b1),
      .grant(pick_grant),
      .grant_index(pick_index),
      .grant_valid(pick_any)
  );

  assign pick_valid = pick_any;
  assign pick_tenant = tenant_t'(pick_index);
  assign pick_need = head_need[pick_index];
  assign pick_tag = head_tag[pick_index];
  assign pick_load = (list_count[pick_index] != LIST_W'(1));

  // Read the record and the successor of the pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid  <= 1'b0;
      read_load   <= 1'b0;
      grant_valid <= 1'b0;
      load_valid  <= 1'b0;
      copy_recent <= '0;
    end else begin
      read_valid  <= pick_valid;
      read_load   <= pick_valid && pick_load;
      grant_valid <= read_valid;
      load_valid  <= read_valid && read_load;
      copy_recent <= {copy_recent[0], pick_valid && head_copy[pick_index]};
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      read_tag <= pick_tag;
      read_tenant <= pick_index;
    end
    if (read_valid) begin
      load_tenant <= read_tenant;
    end
  end

  // Move every list's head, tail and length
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      logic picked;
      logic appended;
      logic loaded;
      picked = pick_valid && (pick_index == TENANT_AW'(tenant));
      appended = append_valid && (append_index == TENANT_AW'(tenant));
      loaded = load_valid && (load_tenant == TENANT_AW'(tenant));
      head_ok_next[tenant] = head_ok[tenant];
      head_need_next[tenant] = head_need[tenant];
      head_charge_next[tenant] = head_charge[tenant];
      if (appended && (list_count[tenant] == LIST_W'(picked))) begin
        head_ok_next[tenant] = 1'b1;
        head_need_next[tenant] = append_need;
        head_charge_next[tenant] = append_charge;
      end else if (loaded) begin
        head_ok_next[tenant] = 1'b1;
        head_need_next[tenant] = next_read.need;
        head_charge_next[tenant] = next_read.charge;
      end else if (picked) begin
        head_ok_next[tenant] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      list_count_next[tenant] = list_count[tenant] +
          LIST_W'(append_valid && (append_index == TENANT_AW'(tenant))) -
          LIST_W'(pick_valid && (pick_index == TENANT_AW'(tenant)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ok <= '0;
      backlog <= '0;
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        list_count[tenant] <= '0;
      end
    end else begin
      head_ok <= head_ok_next;
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        list_count[tenant] <= list_count_next[tenant];
        backlog[tenant] <= (list_count_next[tenant] >= LIST_W'(HOLD_PIECES));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      head_need[tenant] <= head_need_next[tenant];
      head_charge[tenant] <= head_charge_next[tenant];
      if (append_valid && (append_index == TENANT_AW'(tenant))) begin
        tail_tag[tenant] <= append_tag[TAG_AW-1:0];
        if (list_count[tenant] == LIST_W'(pick_valid && (pick_index == TENANT_AW'(tenant)))) begin
          head_tag[tenant]   <= append_tag[TAG_AW-1:0];
          head_turns[tenant] <= append_turns;
          head_copy[tenant]  <= append_copy;
        end
      end
      if (load_valid && (load_tenant == TENANT_AW'(tenant))) begin
        head_tag[tenant]   <= next_read.tag;
        head_turns[tenant] <= next_read.turns;
        head_copy[tenant]  <= next_read.copy;
      end
    end
  end

  // Keep each piece's landing charge until host-in sends its landing event
  assign charge_write.tenant = append_index;
  assign charge_write.charge = append_charge;

  fxn_lib_ram_1r1w #(
      .DEPTH(CFG.num_tag),
      .WIDTH($bits(charge_rec_t))
  ) u_charges (
      .clk(clk),
      .write_en(append_valid),
      .write_addr(append_tag[TAG_AW-1:0]),
      .write_data(charge_write),
      .read_en(land_done_valid),
      .read_addr(land_done_tag[TAG_AW-1:0]),
      .read_data(charge_read)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
    end else begin
      release_valid <= land_done_valid;
    end
  end

  // Count each tenant's landing slots, charged a cycle after the pick and released a cycle after
  // the landing event. Nothing here reads the pick itself, so the pick's chunk count keeps its
  // load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        land_count[tenant] <= '0;
      end
    end else begin
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        land_count[tenant] <= land_held[tenant][LAND_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      last_charge[tenant] <= head_charge[tenant];
    end
  end

  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      land_held[tenant] = (LAND_W + 1)'(land_count[tenant]) +
          ((read_valid && (read_tenant == TENANT_AW'(tenant))) ?
           (LAND_W + 1)'(last_charge[tenant]) : '0) -
          ((release_valid && (charge_read.tenant == TENANT_AW'(tenant))) ?
           (LAND_W + 1)'(charge_read.charge) : '0);
    end
  end

  // Check the next head's charge against the cap. A picked tenant has a head in the next cycle
  // only when a piece joins a list of one as it leaves, and then adds the charge of the piece it
  // loses. That case is checked both ways whether or not the pick took the tenant, so the check
  // does not wait for the pick. A piece whose charge alone passes the cap goes when its tenant
  // holds no slots, so it can't wait for ever.
  always_comb begin
    for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
      logic appended;
      logic loaded;
      dmov_charge_t stay_charge;
      logic [LAND_W:0] picked_held;
      appended = append_valid && (append_index == TENANT_AW'(tenant));
      loaded = load_valid && (load_tenant == TENANT_AW'(tenant));
      if (appended && (list_count[tenant] == '0)) begin
        stay_charge = append_charge;
      end else if (loaded) begin
        stay_charge = next_read.charge;
      end else begin
        stay_charge = head_charge[tenant];
      end
      picked_held = land_held[tenant] + (LAND_W + 1)'(head_charge[tenant]);
      land_stay[tenant] = (stay_charge == '0) || (land_held[tenant] == '0) ||
          (land_held[tenant] + (LAND_W + 1)'(stay_charge) <= (LAND_W + 1)'(LANDING_CAP));
      land_picked[tenant] = (append_charge == '0) || (picked_held == '0) ||
          (picked_held + (LAND_W + 1)'(append_charge) <= (LAND_W + 1)'(LANDING_CAP));
      land_ok[tenant] = land_stay[tenant] &&
          (land_picked[tenant] || !(appended && (list_count[tenant] == LIST_W'(1))));
    end
  end

  // Check every head against the next cycle's counters, beside the reserved chunks
  assign free_less_reserve = (CMP_W'(free_next) > CMP_W'(reserve_need)) ?
      CMP_W'(free_next) - CMP_W'(reserve_need) : '0;
  assign ring_less_reserve = (CMP_W'(ring_free_next) > CMP_W'(reserve_need)) ?
      CMP_W'(ring_free_next) - CMP_W'(reserve_need) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit <= '0;
      starved <= '0;
      holds <= '0;
    end else begin
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        logic credit;
        logic rule;
        logic room;
        logic room_beside;
        credit = (used_next[tenant] == '0) || (used_next[tenant] == kept_next[tenant]) ||
            (CMP_W'(used_next[tenant]) + CMP_W'(head_need_next[tenant]) <=
             CMP_W'(tenant_cfg[tenant].credit_cap));
        rule = credit && land_ok[tenant];
        room = (CMP_W'(head_need_next[tenant]) <= CMP_W'(free_next)) &&
            (CMP_W'(head_need_next[tenant]) <= CMP_W'(ring_free_next));
        room_beside = (CMP_W'(head_need_next[tenant]) <= free_less_reserve) &&
            (CMP_W'(head_need_next[tenant]) <= ring_less_reserve);
        holds[tenant]   <= head_ok_next[tenant] && rule;
        starved[tenant] <= head_ok_next[tenant] && rule && !room;
        if (reserve_valid && (reserve_tenant != TENANT_AW'(tenant))) begin
          fit[tenant] <= head_ok_next[tenant] && rule && room_beside;
        end else begin
          fit[tenant] <= head_ok_next[tenant] && rule && room;
        end
      end
    end
  end

  // Reserve chunks for one starved head at a time
  fxn_lib_rr_arb #(
      .N(NUM_TENANT)
  ) u_reserve (
      .clk(clk),
      .rst_n(rst_n),
      .request(starved),
      .advance(reserve_take),
      .grant(reserve_grant),
      .grant_index(reserve_index),
      .grant_valid(reserve_any)
  );

  assign reserve_release = reserve_valid &&
      ((pick_valid && (pick_index == reserve_tenant)) || !holds[reserve_tenant]);
  assign reserve_take = !reserve_valid && reserve_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_valid  <= 1'b0;
      reserve_tenant <= '0;
      reserve_need   <= '0;
    end else if (reserve_release) begin
      reserve_valid <= 1'b0;
      reserve_need  <= '0;
    end else if (reserve_take) begin
      reserve_valid  <= 1'b1;
      reserve_tenant <= reserve_index;
      reserve_need   <= head_need[reserve_index];
    end
  end

  // Serve each tenant once a round, and charge a piece's further turns as debt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served <= '0;
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        debt[tenant] <= '0;
      end
    end else begin
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        if (pick_valid && (pick_index == TENANT_AW'(tenant))) begin
          served[tenant] <= 1'b1;
          debt[tenant]   <= head_turns[tenant];
        end else if (new_round) begin
          served[tenant] <= 1'b0;
          debt[tenant]   <= (debt[tenant] != '0) ? debt[tenant] - 1'b1 : '0;
        end
      end
    end
  end

  logic unused_grant;
  assign unused_grant = ^{reserve_grant, pick_grant, append_tag, land_done_tag};

`ifndef SYNTHESIS
  localparam int unsigned WAIT_BOUND = (1 << TURN_W) * (NUM_TENANT + 16) + 3;
  logic [$clog2(WAIT_BOUND+1):0] wait_cycles[NUM_TENANT];

  // Count the cycles a ready head waits with room behind the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        wait_cycles[tenant] <= '0;
      end
    end else begin
      for (int tenant = 0; tenant < NUM_TENANT; tenant++) begin
        if (!ready[tenant] || (pick_valid && (pick_index == TENANT_AW'(tenant)))) begin
          wait_cycles[tenant] <= '0;
        end else if (gate) begin
          wait_cycles[tenant] <= wait_cycles[tenant] + 1'b1;
        end
      end
    end
  end

  for (genvar tenant = 0; tenant < NUM_TENANT; tenant++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_n) int'(wait_cycles[tenant]) < WAIT_BOUND)
    else $error("fxn_dmov_credit: tenant %0d ready past the wait bound", tenant);
    assert property (@(posedge clk) disable iff (!rst_n) list_count[tenant] <= LIST_W'(CFG.num_tag))
    else $error("fxn_dmov_credit: tenant %0d list longer than the tags", tenant);
    assert property (@(posedge clk) disable iff (!rst_n) head_ok[tenant] |-> list_count[tenant] != '0)
    else $error("fxn_dmov_credit: tenant %0d head loaded in an empty list", tenant);
  end

  for (genvar tenant = 0; tenant < NUM_TENANT; tenant++) begin : g_land_checks
    assert property (@(posedge clk) disable iff (!rst_n) !land_held[tenant][LAND_W])
    else $error("fxn_dmov_credit: tenant %0d landing count out of range", tenant);
  end

  assert property (@(posedge clk) disable iff (!rst_n) release_valid |->
      (LAND_W + 1)'(charge_read.charge) <= (LAND_W + 1)'(land_count[charge_read.tenant]) +
      ((read_valid && (read_tenant == charge_read.tenant)) ?
       (LAND_W + 1)'(last_charge[charge_read.tenant]) : '0))
  else $error("fxn_dmov_credit: tenant %0d releases %0d landing slots and holds fewer", charge_read.tenant,
              charge_read.charge);
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid && (head_charge[pick_index] != '0) |->
      (land_held[pick_index] == '0) ||
      (land_held[pick_index] + (LAND_W + 1)'(head_charge[pick_index]) <= (LAND_W + 1)'(LANDING_CAP)))
  else $error("fxn_dmov_credit: tenant %0d picked past its landing cap", pick_index);
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> head_ok[pick_index])
  else $error("fxn_dmov_credit: pick of a tenant without a loaded head");
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> !head_ok[load_tenant] && (list_count[load_tenant] != '0))
  else $error("fxn_dmov_credit: successor loaded over a live head");
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && append_valid && (append_index == load_tenant) |->
      list_count[load_tenant] != '0)
  else $error("fxn_dmov_credit: append to an empty list while its successor loads");
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> gate)
  else $error("fxn_dmov_credit: pick without room behind the grant");
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid && head_copy[pick_index] |-> copy_ok)
  else $error("fxn_dmov_credit: Copy destination picked without the engine's room");
`endif

endmodule
