// Walker requests of granted pieces

module fxn_dmov_wreq
  import fxn_pkg::*;
  import fxn_dmov_pkg::*;
#(
    parameter fxn_cfg_t CFG = FXN_CFG_FULL,
    localparam int unsigned SLOT_AW = $clog2(CFG.num_slot),
    localparam int unsigned TAG_AW = $clog2(CFG.num_tag)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Commands that strip the PI on the host side, by slot
    input  logic                     ctx_valid,
    input  slot_t                    ctx_slot,
    input  logic                     ctx_strip,
    input  logic                     ctx_sgl,
    // Pieces in grant order
    input  logic                     job_valid,
    output logic                     job_ready,
    input  dmov_job_t                job,
    // Whether the write region of a Compare-and-Write landed without metadata, by tag
    input  logic        [TAG_AW-1:0] landed_tag,
    output logic                     landed_strip,
    // Walker requests
    output logic                     seg_req_valid,
    input  logic                     seg_req_ready,
    output seg_req_t                 seg_req,
    // Requests in flight, in walker answer order
    output logic                     route_push,
    input  logic                     route_room,
    output dmov_route_t              route
);

  localparam int unsigned RUN_MAX = 2 ** DMOV_RUN_W;
  localparam int unsigned BLOCK_BYTES = 512;

  // Run being formed
  logic form_valid;
  dmov_job_t form_job;
  logic [DMOV_RUN_W-1:0] form_less;
  logic form_runs;
  bytes_t form_next_data;
  bytes_t form_next_meta;
  bytes_t form_data_total;
  bytes_t form_meta_total;

  // Run being asked for
  logic issue_valid;
  dmov_job_t issue_job;
  logic [DMOV_RUN_W-1:0] issue_less;
  logic [DMOV_UNIT_W-1:0] issue_data_unit;
  logic [DMOV_UNIT_W-1:0] issue_meta_unit;
  logic issue_half;
  logic issue_second;

  logic job_runs;
  logic joins;
  logic form_close;
  logic issue_free;
  logic move;
  logic start;
  logic absorb;
  logic request;
  dmov_route_t route_next;
  logic [CFG.num_slot-1:0] slot_strip;
  logic [CFG.num_slot-1:0] slot_sgl;
  logic [CFG.num_tag-1:0] tag_strip;
  logic job_second_strip;
  logic form_strip;
  logic issue_strip;
  logic second_plain;
  bytes_t plain_length;

  // Parts of a read with separate metadata, asked for metadata first
  logic form_split;
  logic issue_split;
  bytes_t chunk_data;
  bytes_t chunk_meta;
  bytes_t part_data;
  bytes_t part_meta;
  bytes_t rest_data;
  bytes_t rest_meta;
  bytes_t next_data;
  bytes_t next_meta;
  bytes_t form_part_blocks;
  bytes_t first_chunk_data;
  bytes_t first_chunk_meta;

  // Keep the strip flag of every slot. The Write of a fused pair may strip the PI while its
  // Compare moves metadata, so each host region of the pair is asked for by its own command.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_strip <= '0;
      slot_sgl   <= '0;
    end else if (ctx_valid) begin
      slot_strip[ctx_slot[SLOT_AW-1:0]] <= ctx_strip;
      slot_sgl[ctx_slot[SLOT_AW-1:0]]   <= ctx_sgl;
    end
  end

  assign job_second_strip = job.two_regions && slot_strip[job.second_slot[SLOT_AW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_strip <= '0;
    end else if (job_valid && job_ready) begin
      tag_strip[job.tag[TAG_AW-1:0]] <= job_second_strip;
    end
  end

  assign landed_strip = tag_strip[landed_tag];

  // Gather one-block 512-byte writes of one command whose host bytes follow each other. A run
  // asks for all its data before its metadata, and the write segment queues hold each piece's
  // data until its metadata comes, so SGL data with separate metadata never runs: its Data
  // Blocks can outnumber the queue.
  assign job_runs = job.is_write && !job.two_regions && (job.data_length == bytes_t'(BLOCK_BYTES)) &&
      !(job.has_meta && slot_sgl[job.slot[SLOT_AW-1:0]]);
  assign joins = form_valid && form_runs && job_runs && (job.slot == form_job.slot) &&
      (job.has_meta == form_job.has_meta) && (job.meta_length == form_job.meta_length) &&
      (job.data_offset == form_next_data) && (job.meta_offset == form_next_meta) &&
      (form_less != DMOV_RUN_W'(RUN_MAX - 1));

  // Close the run when it is full, when the next piece can't join, or when no piece waits
  assign form_close = form_valid && (!job_valid || !joins);
  assign issue_free = !issue_valid || (request && route_next.final_seg);
  assign move = form_close && issue_free;
  assign start = job_valid && (!form_valid || move);
  assign absorb = job_valid && joins;
  assign job_ready = start || absorb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      form_valid <= 1'b0;
    end else if (start) begin
      form_valid <= 1'b1;
    end else if (move) begin
      form_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      form_job <= job;
      form_strip <= job_second_strip;
      form_less <= '0;
      form_runs <= job_runs;
      form_next_data <= job.data_offset + job.data_length;
      form_next_meta <= job.meta_offset + job.meta_length;
      form_data_total <= job.data_length;
      form_meta_total <= job.meta_length;
    end else if (absorb) begin
      form_less <= form_less + 1'b1;
      form_next_data <= form_next_data + job.data_length;
      form_next_meta <= form_next_meta + job.meta_length;
      form_data_total <= form_data_total + job.data_length;
      form_meta_total <= form_meta_total + job.meta_length;
    end
  end

  // Size the parts by the most whole blocks whose metadata fits in 512 bytes
  function automatic logic [6:0] part_blocks(input logic [3:0] md8);
    logic [6:0] blocks;
    case (md8)
      4'd1: blocks = 7'd64;
      4'd2: blocks = 7'd32;
      4'd3: blocks = 7'd21;
      4'd4: blocks = 7'd16;
      4'd5: blocks = 7'd12;
      4'd6: blocks = 7'd10;
      4'd7: blocks = 7'd9;
      default: blocks = 7'd8;
    endcase
    return blocks;
  endfunction

  assign form_split = !form_job.is_write && form_job.has_meta;
  assign form_part_blocks = bytes_t'(part_blocks(form_job.md8));
  assign first_chunk_data = form_job.lba_4k ? (form_part_blocks << 12) : (form_part_blocks << 9);
  assign first_chunk_meta = (form_part_blocks * bytes_t'(form_job.md8)) << 3;

  // Ask for data then metadata of each host region, the write region of a CAW from its second slot
  assign request = seg_req_valid && seg_req_ready;
  assign seg_req_valid = issue_valid && route_room;
  assign route_push = request;
  assign route = route_next;

  // A write region that strips the PI takes the data alone, which for extended blocks is the
  // compare length less the metadata bytes
  assign second_plain = issue_second && issue_strip;
  assign plain_length = issue_job.has_meta ? issue_job.data_length :
      issue_job.data_length - issue_job.meta_length;

  always_comb begin
    seg_req.tag = issue_job.tag;
    seg_req.slot = issue_second ? issue_job.second_slot : issue_job.slot;
    seg_req.is_meta = issue_half;
    seg_req.offset = issue_half ? issue_job.meta_offset : issue_job.data_offset;
    seg_req.length = issue_half ? issue_job.meta_length :
        (second_plain ? plain_length : issue_job.data_length);
    route_next.is_write = issue_job.is_write;
    route_next.is_meta = issue_half;
    route_next.second = issue_second;
    route_next.region_end = issue_half || !issue_job.has_meta || second_plain;
    route_next.final_seg = route_next.region_end && (issue_second || !issue_job.two_regions);
    route_next.meta_follows = !issue_half && issue_job.has_meta && !second_plain;
    route_next.list_more = 1'b0;
    route_next.run_less = issue_less;
    route_next.unit = issue_half ? issue_meta_unit : issue_data_unit;
    if (issue_split) begin
      seg_req.length = issue_half ? part_meta : part_data;
      route_next.region_end = 1'b1;
      route_next.final_seg = !issue_half && (rest_data == '0);
      route_next.meta_follows = 1'b0;
      route_next.list_more = issue_half ? (rest_meta != '0) : (rest_data != '0);
    end
  end

  // Take the next part of each list off what is left
  assign next_data = (rest_data > chunk_data) ? chunk_data : rest_data;
  assign next_meta = (rest_meta > chunk_meta) ? chunk_meta : rest_meta;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid  <= 1'b0;
      issue_half   <= 1'b0;
      issue_second <= 1'b0;
    end else begin
      if (move) begin
        issue_valid  <= 1'b1;
        issue_half   <= form_split;
        issue_second <= 1'b0;
      end else if (request && issue_split) begin
        issue_valid <= !route_next.final_seg;
        issue_half  <= !issue_half;
      end else if (request) begin
        issue_valid  <= !route_next.final_seg;
        issue_half   <= !route_next.region_end;
        issue_second <= issue_second || route_next.region_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      issue_job <= form_job;
      issue_strip <= form_strip;
      issue_job.data_length <= form_data_total;
      issue_job.meta_length <= form_meta_total;
      issue_less <= form_less;
      issue_data_unit <= DMOV_UNIT_W'(form_job.data_length);
      issue_meta_unit <= DMOV_UNIT_W'(form_job.meta_length);
      issue_split <= form_split;
      chunk_data <= first_chunk_data;
      chunk_meta <= first_chunk_meta;
      part_data <= (form_data_total > first_chunk_data) ? first_chunk_data : form_data_total;
      part_meta <= (form_meta_total > first_chunk_meta) ? first_chunk_meta : form_meta_total;
      rest_data <= (form_data_total > first_chunk_data) ? form_data_total - first_chunk_data : '0;
      rest_meta <= (form_meta_total > first_chunk_meta) ? form_meta_total - first_chunk_meta : '0;
    end else if (request && issue_split && issue_half) begin
      issue_job.meta_offset <= issue_job.meta_offset + part_meta;
      part_meta <= next_meta;
      rest_meta <= rest_meta - next_meta;
    end else if (request && issue_split) begin
      issue_job.data_offset <= issue_job.data_offset + part_data;
      part_data <= next_data;
      rest_data <= rest_data - next_data;
    end
  end

  // The block format is read from the piece as it forms
  logic unused_format;
  assign unused_format = ^{issue_job.lba_4k, issue_job.md8};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) seg_req_valid && !seg_req_ready |=>
      seg_req_valid && $stable(
      seg_req
  ))
  else $error("fxn_dmov_wreq: segment request changed under backpressure");
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && issue_less != '0 |->
      !issue_job.two_regions && issue_job.is_write)
  else $error("fxn_dmov_wreq: run of pieces that are not one-block writes");
  assert property (@(posedge clk) disable iff (!rst_n) request && second_plain |->
      !issue_half && (issue_job.data_offset == '0))
  else $error("fxn_dmov_wreq: stripped write region asked for metadata or at an offset");
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid && $stable(
      job
  ))
  else $error("fxn_dmov_wreq: piece changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) request && issue_split |->
      seg_req.length != '0 && (issue_half ? part_meta <= chunk_meta : part_data <= chunk_data))
  else $error("fxn_dmov_wreq: read part empty or larger than its blocks");
  assert property (@(posedge clk) disable iff (!rst_n) request && issue_split && !issue_half |->
      (rest_data == '0) == (part_meta == '0))
  else $error("fxn_dmov_wreq: data and metadata parts out of step");
  assert property (@(posedge clk) disable iff (!rst_n) move && form_split |->
      form_job.md8 != '0 && form_less == '0)
  else $error("fxn_dmov_wreq: read parts without metadata or in a run");
`endif

endmodule
