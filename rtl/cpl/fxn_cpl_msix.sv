// Interrupt coalescing and MSI-X messages

module fxn_cpl_msix
  import fxn_pkg::*;
#(
    parameter int unsigned NUM_VEC = 129
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ctrl_en,
    input  vec_cfg_t                        vec_cfg           [NUM_VEC],
    input  logic        [             19:0] coal_tick,
    // CQE posted on a vector
    input  logic                            post_valid,
    input  vec_t                            post_vector,
    // MSI-X capability and table
    input  logic                            msix_enable,
    input  logic                            msix_function_mask,
    input  logic        [      NUM_VEC-1:0] msix_mask,
    output logic                            msix_rd_valid,
    output vec_t                            msix_rd_vector,
    input  msix_entry_t                     msix_rd_entry,
    output logic        [      NUM_VEC-1:0] msix_pending,
    // Message write
    output logic                            msix_awvalid,
    input  logic                            msix_awready,
    output addr_t                           msix_awaddr,
    output logic                            msix_wvalid,
    input  logic                            msix_wready,
    output logic        [  MSIX_DATA_W-1:0] msix_wdata,
    output logic        [MSIX_DATA_W/8-1:0] msix_wstrb,
    input  logic                            msix_bvalid,
    output logic                            msix_bready,
    input  logic        [              1:0] msix_bresp,
    // Write error
    output logic                            error_valid,
    input  logic                            error_ready,
    output vec_t                            error_vector,
    // No message owed or on the bus
    output logic                            idle
);

  localparam int unsigned VEC_AW = (NUM_VEC > 1) ? $clog2(NUM_VEC) : 1;
  localparam int unsigned COUNT_W = 9;

  // Time unit prescaler shared by every vector
  logic [19:0] tick_count;
  logic tick;

  assign tick = (tick_count + 1'b1 >= coal_tick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= '0;
    end else begin
      tick_count <= tick ? '0 : tick_count + 1'b1;
    end
  end

  // Register the posted CQE
  logic post_q;
  vec_t post_vector_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_q <= 1'b0;
      post_vector_q <= '0;
    end else begin
      post_q <= post_valid && (post_vector < vec_t'(NUM_VEC));
      post_vector_q <= post_vector;
    end
  end

  // Coalescing state per vector
  logic [COUNT_W-1:0] count[NUM_VEC];
  logic [COUNT_W-1:0] ticks[NUM_VEC];
  logic [NUM_VEC-1:0] armed;
  logic [NUM_VEC-1:0] owed;
  logic [NUM_VEC-1:0] hit;
  logic [NUM_VEC-1:0] due;
  logic [NUM_VEC-1:0] sendable;
  logic [NUM_VEC-1:0] send_clear;

  // A message is due on every CQE for vector 0, coalescing disable or a zero time
  always_comb begin
    for (int v = 0; v < NUM_VEC; v++) begin
      logic immediate;
      logic count_due;
      logic time_due;
      hit[v] = post_q && (post_vector_q == vec_t'(v));
      immediate = (v == 0) || vec_cfg[v].coal_disable || (vec_cfg[v].time_units == '0);
      count_due = hit[v] && (immediate || (count[v] >= COUNT_W'(vec_cfg[v].threshold)));
      time_due = tick && armed[v] && (ticks[v] >= COUNT_W'(vec_cfg[v].time_units));
      due[v] = count_due || time_due;
      sendable[v] = msix_enable && !msix_function_mask && !msix_mask[v];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= '0;
      owed  <= '0;
      for (int v = 0; v < NUM_VEC; v++) begin
        count[v] <= '0;
        ticks[v] <= '0;
      end
    end else if (!ctrl_en) begin
      // Drop every vector's coalescing state while the controller is disabled or resetting
      armed <= '0;
      owed  <= '0;
      for (int v = 0; v < NUM_VEC; v++) begin
        count[v] <= '0;
        ticks[v] <= '0;
      end
    end else begin
      for (int v = 0; v < NUM_VEC; v++) begin
        if (due[v]) begin
          count[v] <= '0;
          ticks[v] <= '0;
          armed[v] <= 1'b0;
          owed[v]  <= 1'b1;
        end else begin
          if (hit[v]) begin
            count[v] <= count[v] + 1'b1;
            if (!armed[v]) begin
              armed[v] <= 1'b1;
              ticks[v] <= '0;
            end
          end
          if (tick && armed[v]) begin
            ticks[v] <= ticks[v] + 1'b1;
          end
          if (send_clear[v]) begin
            owed[v] <= 1'b0;
          end
        end
      end
    end
  end

  assign msix_pending = owed & ~sendable;

  // Pick an owed vector that can be sent
  logic [VEC_AW-1:0] pick_index;
  logic pick_valid;
  logic pick_take;

  fxn_cpl_pick #(
      .N(NUM_VEC),
      .GROUP(16)
  ) u_vec_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(owed & sendable),
      .advance(pick_take),
      .grant_valid(pick_valid),
      .grant_index(pick_index)
  );

  // Message sender, one message outstanding
  typedef enum logic [2:0] {
    MS_IDLE,
    MS_READ,
    MS_ENTRY,
    MS_SEND,
    MS_RESP,
    MS_ERROR
  } msg_state_e;

  msg_state_e state;
  vec_t vector;
  logic aw_done;
  logic w_done;

  assign pick_take = (state == MS_IDLE) && pick_valid && ctrl_en;

  always_comb begin
    send_clear = '0;
    if (pick_take) begin
      send_clear[pick_index] = 1'b1;
    end
  end

  assign msix_rd_valid = (state == MS_READ);
  assign msix_rd_vector = vector;
  assign msix_awvalid = (state == MS_SEND) && !aw_done;
  assign msix_wvalid = (state == MS_SEND) && !w_done;
  assign msix_wstrb = '1;
  assign msix_bready = (state == MS_RESP);
  assign error_valid = (state == MS_ERROR);
  assign error_vector = vector;
  assign idle = (state == MS_IDLE) && !post_q && ((owed & sendable) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= MS_IDLE;
      vector  <= '0;
      aw_done <= 1'b0;
      w_done  <= 1'b0;
    end else begin
      case (state)
        MS_IDLE: begin
          if (pick_take) begin
            vector <= vec_t'(pick_index);
            state  <= MS_READ;
          end
        end
        MS_READ: begin
          state <= MS_ENTRY;
        end
        MS_ENTRY: begin
          aw_done <= 1'b0;
          w_done  <= 1'b0;
          state   <= MS_SEND;
        end
        MS_SEND: begin
          if (msix_awvalid && msix_awready) begin
            aw_done <= 1'b1;
          end
          if (msix_wvalid && msix_wready) begin
            w_done <= 1'b1;
          end
          if ((aw_done || msix_awready) && (w_done || msix_wready)) begin
            state <= MS_RESP;
          end
        end
        MS_RESP: begin
          if (msix_bvalid) begin
            state <= (msix_bresp != AXI_RESP_OKAY) ? MS_ERROR : MS_IDLE;
          end
        end
        default: begin
          if (error_ready) begin
            state <= MS_IDLE;
          end
        end
      endcase
    end
  end

  // Table entry arrives one cycle after the read
  always_ff @(posedge clk) begin
    if (state == MS_ENTRY) begin
      msix_awaddr <= msix_rd_entry.addr;
      msix_wdata  <= msix_rd_entry.data;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
                   msix_awvalid && !msix_awready |=> msix_awvalid && $stable(
      msix_awaddr
  ))
  else $error("fxn_cpl_msix: message address withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n)
                   msix_wvalid && !msix_wready |=> msix_wvalid && $stable(
      msix_wdata
  ))
  else $error("fxn_cpl_msix: message data withdrawn");
  assert property (@(posedge clk) disable iff (!rst_n) msix_bvalid |-> state == MS_RESP)
  else $error("fxn_cpl_msix: write response without a message");
  assert property (@(posedge clk) disable iff (!rst_n) error_valid && !error_ready |=> error_valid)
  else $error("fxn_cpl_msix: error event withdrawn");
`endif

endmodule
