// Namespace, tenant and vector tables

module fxn_regs_tables
  import fxn_pkg::*;
  import fxn_regs_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Word writes
    input  logic                            ns_write,
    input  logic                            tenant_write,
    input  logic                            vec_write,
    input  logic        [      INDEX_W-1:0] write_index,
    input  logic        [              3:0] write_word,
    input  logic        [  LITE_DATA_W-1:0] write_data,
    input  logic        [LITE_DATA_W/8-1:0] write_strb,
    // Word reads
    input  logic        [      INDEX_W-1:0] read_index,
    input  logic        [              3:0] read_word,
    output logic        [             31:0] ns_read_data,
    output logic        [             31:0] tenant_read_data,
    output logic        [             31:0] vec_read_data,
    // Configuration tables
    output ns_cfg_t                         ns_cfg          [    CFG.num_ns],
    output tenant_cfg_t                     tenant_cfg      [CFG.num_tenant],
    output vec_cfg_t                        vec_cfg         [    CFG.num_qp]
);

  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned NUM_NS = CFG.num_ns;
  localparam int unsigned NUM_TENANT = CFG.num_tenant;
  localparam logic [31:0] VEC_CFG_BITS = 32'h0001_FFFF;
  localparam logic [31:0] NS_BITS[NS_WORDS] = '{
      32'h1F7F_3FFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hF3FF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FF03,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF
  };
  localparam logic [31:0] TENANT_BITS[TENANT_WORDS] = '{
      32'h0000_03FF,
      32'h0000_03FF,
      32'h000F_FFFF,
      32'h001F_FFFF
  };
  localparam logic [31:0] TENANT_RESET[TENANT_WORDS] = '{32'd16, 32'd512, 32'd40960, 32'd131072};
  // A Copy's destination run must fit the tracker's 17-bit block counts
  localparam int unsigned MCL_WORD = 11;
  localparam logic [31:0] MCL_MAX = 32'd131071;

  logic [31:0] ns_word[NUM_NS][NS_WORDS];
  logic [31:0] tenant_word[NUM_TENANT][TENANT_WORDS];
  logic [31:0] vec_word[NUM_QP];

  // Write the namespace, tenant and vector tables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int n = 0; n < NUM_NS; n++) begin
        for (int w = 0; w < NS_WORDS; w++) begin
          ns_word[n][w] <= '0;
        end
      end
    end else if (ns_write) begin
      for (int n = 0; n < NUM_NS; n++) begin
        for (int w = 0; w < NS_WORDS; w++) begin
          logic [31:0] merged;
          merged = merge(ns_word[n][w], write_data, write_strb, NS_BITS[w]);
          if ((w == MCL_WORD) && (merged > MCL_MAX)) begin
            merged = MCL_MAX;
          end
          if ((write_index == INDEX_W'(n)) && (write_word == 4'(w))) begin
            ns_word[n][w] <= merged;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TENANT; t++) begin
        for (int w = 0; w < TENANT_WORDS; w++) begin
          tenant_word[t][w] <= TENANT_RESET[w];
        end
      end
    end else if (tenant_write) begin
      for (int t = 0; t < NUM_TENANT; t++) begin
        for (int w = 0; w < TENANT_WORDS; w++) begin
          if ((write_index == INDEX_W'(t)) && (write_word == 4'(w))) begin
            tenant_word[t][w] <= merge(tenant_word[t][w], write_data, write_strb, TENANT_BITS[w]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_QP; v++) begin
        vec_word[v] <= '0;
      end
    end else if (vec_write) begin
      for (int v = 0; v < NUM_QP; v++) begin
        if (write_index == INDEX_W'(v)) begin
          vec_word[v] <= merge(vec_word[v], write_data, write_strb, VEC_CFG_BITS);
        end
      end
    end
  end

  // Select the word read back
  // Every entry and word is compared with the address, so no read goes past an array. The
  // decode only marks these regions for words that exist.
  always_comb begin
    ns_read_data = '0;
    for (int n = 0; n < NUM_NS; n++) begin
      for (int w = 0; w < NS_WORDS; w++) begin
        if ((read_index == INDEX_W'(n)) && (read_word == 4'(w))) begin
          ns_read_data = ns_read_data | ns_word[n][w];
        end
      end
    end
  end

  always_comb begin
    tenant_read_data = '0;
    for (int t = 0; t < NUM_TENANT; t++) begin
      for (int w = 0; w < TENANT_WORDS; w++) begin
        if ((read_index == INDEX_W'(t)) && (read_word == 4'(w))) begin
          tenant_read_data = tenant_read_data | tenant_word[t][w];
        end
      end
    end
  end

  always_comb begin
    vec_read_data = '0;
    for (int v = 0; v < NUM_QP; v++) begin
      if (read_index == INDEX_W'(v)) begin
        vec_read_data = vec_read_data | vec_word[v];
      end
    end
  end

  // Drive the configuration tables
  for (genvar n = 0; n < NUM_NS; n++) begin : g_ns_cfg
    assign ns_cfg[n].valid = ns_word[n][0][0];
    assign ns_cfg[n].extended = ns_word[n][0][1];
    assign ns_cfg[n].lba_4k = ns_word[n][0][2];
    assign ns_cfg[n].boundary_en = ns_word[n][0][3];
    assign ns_cfg[n].mam = ns_word[n][0][13];
    assign ns_cfg[n].pi_type = ns_word[n][0][5:4];
    assign ns_cfg[n].guard32 = ns_word[n][0][6];
    assign ns_cfg[n].dulbe = ns_word[n][0][7];
    assign ns_cfg[n].tenant = ns_word[n][0][12:8];
    assign ns_cfg[n].md_bytes = ns_word[n][0][22:16];
    assign ns_cfg[n].granule_shift = ns_word[n][0][28:24];
    assign ns_cfg[n].nsze = {ns_word[n][2][15:0], ns_word[n][1]};
    assign ns_cfg[n].nabo = ns_word[n][3][15:0];
    assign ns_cfg[n].awun = ns_word[n][3][31:16];
    assign ns_cfg[n].awupf = ns_word[n][9][15:0];
    assign ns_cfg[n].acwu = ns_word[n][4][15:0];
    assign ns_cfg[n].mssrl = ns_word[n][10][15:0];
    assign ns_cfg[n].msrc = ns_word[n][10][23:16];
    assign ns_cfg[n].mcl = ns_word[n][11];
    assign ns_cfg[n].bucket_base = ns_word[n][4][25:16];
    assign ns_cfg[n].bucket_shift = ns_word[n][4][31:28];
    assign ns_cfg[n].read_pattern = ns_word[n][5];
    assign ns_cfg[n].rate_en = ns_word[n][6][0];
    assign ns_cfg[n].rate_hard = ns_word[n][6][1];
    assign ns_cfg[n].wr_bw_ratio = ns_word[n][6][15:8];
    assign ns_cfg[n].wr_iops_ratio = ns_word[n][6][23:16];
    assign ns_cfg[n].bw_limit = ns_word[n][7][23:0];
    assign ns_cfg[n].iops_limit = ns_word[n][8][23:0];
  end

  for (genvar t = 0; t < NUM_TENANT; t++) begin : g_tenant_cfg
    assign tenant_cfg[t].slot_quota = tenant_word[t][0][SLOT_W:0];
    assign tenant_cfg[t].credit_cap = tenant_word[t][1][CHUNK_W:0];
    assign tenant_cfg[t].read_cap   = tenant_word[t][2][19:0];
    assign tenant_cfg[t].media_cap  = tenant_word[t][3][20:0];
  end

  for (genvar v = 0; v < NUM_QP; v++) begin : g_vec_cfg
    assign vec_cfg[v].threshold = vec_word[v][7:0];
    assign vec_cfg[v].time_units = vec_word[v][15:8];
    assign vec_cfg[v].coal_disable = vec_word[v][16];
  end

`ifndef SYNTHESIS
  for (genvar n = 0; n < NUM_NS; n++) begin : g_mcl
    assert property (@(posedge clk) disable iff (!rst_n) ns_word[n][MCL_WORD] <= MCL_MAX)
    else $error("fxn_regs_tables: MCL of namespace %0d past the tracker's block count", n);
  end
`endif

endmodule
