// MSI-X table

module fxn_regs_msix
  import fxn_pkg::*;
#(
    parameter int unsigned VECTORS = 129
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Register writes and reads
    input  logic                                                  write_held,
    output logic                                                  write_wait,
    input  logic                                                  write_en,
    input  logic        [(VECTORS > 1 ? $clog2(VECTORS) : 1)-1:0] write_vector,
    input  logic        [                                    1:0] write_word,
    input  logic        [                        LITE_DATA_W-1:0] write_data,
    input  logic        [                      LITE_DATA_W/8-1:0] write_strb,
    input  logic                                                  read_en,
    input  logic        [(VECTORS > 1 ? $clog2(VECTORS) : 1)-1:0] read_vector,
    output logic                                                  read_busy,
    output logic        [                        LITE_DATA_W-1:0] read_words       [3],
    // Completion unit read, one cycle latency
    input  logic                                                  entry_read_valid,
    input  vec_t                                                  entry_read_vector,
    output msix_entry_t                                           entry,
    output logic        [                            VECTORS-1:0] mask
);

  localparam int unsigned VSEL_W = (VECTORS > 1) ? $clog2(VECTORS) : 1;
  localparam int unsigned VSEL_SPAN = 2 ** VSEL_W;
  localparam int unsigned LANES = 12;
  localparam int unsigned ENTRY_W = LANES * 8;
  localparam int unsigned MASK_WORD = 3;

  logic [VECTORS-1:0] written;
  logic [VSEL_SPAN-1:0] written_span;
  logic [ENTRY_W-1:0] entry_data;
  logic [ENTRY_W-1:0] merged;
  logic table_held;
  logic table_write;
  logic fetch;
  logic fetched;
  logic [VSEL_W-1:0] read_addr;
  logic port_read;
  logic read_written;
  logic entry_vector_ok;

  // Give the completion unit the read port, so the register read waits a cycle
  assign entry_vector_ok = (entry_read_vector < VEC_W'(VECTORS));
  assign read_busy = entry_read_valid;

  // Read the entry under a held table write, so the write can keep the bytes its strobes leave
  assign table_held = write_held && (write_word != 2'(MASK_WORD));
  assign table_write = write_en && (write_word != 2'(MASK_WORD));
  assign fetch = table_held && !fetched && !entry_read_valid;
  assign write_wait = table_held && !fetched;

  assign port_read = entry_read_valid || read_en || fetch;
  assign read_addr = entry_read_valid ? entry_read_vector[VSEL_W-1:0] :
      (fetch ? write_vector : read_vector);

  // Pad the written flags, so a vector past the last reads as never written
  assign written_span = VSEL_SPAN'(written);

  // Merge the write into the fetched entry, whose bytes read as zero before its first write
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic hit;
      hit = (write_word == 2'(lane / 4)) && write_strb[lane%4];
      if (hit) begin
        merged[lane*8+:8] = write_data[(lane%4)*8+:8];
      end else if (written_span[write_vector]) begin
        merged[lane*8+:8] = entry_data[lane*8+:8];
      end else begin
        merged[lane*8+:8] = 8'h00;
      end
    end
  end

  // Read data is only valid in the cycle after the read, when the write fires or fetches again
  fxn_lib_ram_1r1w #(
      .DEPTH(VECTORS),
      .WIDTH(ENTRY_W),
      .HOLD (1'b0)
  ) u_table_ram (
      .clk(clk),
      .write_en(table_write),
      .write_addr(write_vector),
      .write_data(merged),
      .read_en(port_read),
      .read_addr(read_addr),
      .read_data(entry_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      mask <= '1;
      read_written <= 1'b0;
      fetched <= 1'b0;
    end else begin
      fetched <= fetch;
      if (table_write) begin
        written[write_vector] <= 1'b1;
      end
      if (write_en && (write_word == 2'(MASK_WORD)) && write_strb[0]) begin
        mask[write_vector] <= write_data[0];
      end
      if (port_read) begin
        read_written <= written_span[read_addr] && (!entry_read_valid || entry_vector_ok);
      end
    end
  end

  assign read_words[0] = read_written ? entry_data[31:0] : '0;
  assign read_words[1] = read_written ? entry_data[63:32] : '0;
  assign read_words[2] = read_written ? entry_data[95:64] : '0;
  assign entry.addr = {read_words[1], read_words[0]};
  assign entry.data = read_words[2];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) entry_read_valid |-> entry_vector_ok)
  else $error("fxn_regs_msix: read of a vector past the table");
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> fetched)
  else $error("fxn_regs_msix: table write without the entry fetched in the cycle before");
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> table_held)
  else $error("fxn_regs_msix: table write that was not held");
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> !read_en)
  else $error("fxn_regs_msix: entry fetch beside a register read");
  assert property (@(posedge clk) disable iff (!rst_n)
      fetched && table_held |-> $stable(write_vector))
  else $error("fxn_regs_msix: held write changed vector after its fetch");
`endif

endmodule
