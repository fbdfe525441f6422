// MSI-X message sink

module fxn_tb_msix
  import fxn_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        awvalid,
    output logic        awready,
    input  logic [63:0] awaddr,
    input  logic        wvalid,
    output logic        wready,
    input  logic [31:0] wdata,
    input  logic [ 3:0] wstrb,
    output logic        bvalid,
    input  logic        bready,
    output logic [ 1:0] bresp,
    input  logic        enable,
    input  logic        function_mask
);

  // Environment of the instance, which a bench of several instances sets for each one
  fxn_tb_env env = fxn_tb_pkg::env;

  bit address_taken;
  bit data_taken;
  addr_t address;
  bit [31:0] data;
  longint unsigned start_cycle;
  bit started;
  int response_wait;
  int error_count;
  int ready_percent;
  int response_delay_max;
  bit responding;
  longint unsigned respond_at;

  // A test may delay each write response by up to response_delay_max cycles
  initial begin
    error_count = 0;
    ready_percent = 80;
    response_delay_max = 0;
  end

  // Check one message against the table and the CQEs it covers
  function automatic void check_message(addr_t message_address, bit [31:0] message_data,
                                        longint unsigned issued);
    int vector = -1;
    msix_message_t record;
    for (int v = 0; v < VectorCount; v++)
    if (env.msix_address[v] == message_address && env.msix_data[v] == message_data) begin
      vector = v;
      break;
    end
    record.address = message_address;
    record.data = message_data;
    record.cycle = issued;
    env.msix_log.push_back(record);
    env.msix_vector_log.push_back(vector);
    if (vector < 0) begin
      env.fail($sformatf("MSI-X message to %0h data %08h matches no table entry", message_address,
                         message_data));
      return;
    end
    if (!enable || function_mask)
      env.fail($sformatf("MSI-X message on vector %0d while the function is disabled or masked",
                         vector));
    if (env.msix_masked[vector])
      env.fail($sformatf("MSI-X message on masked vector %0d", vector));
    while (env.msix_covered[vector].size() > 0 && env.msix_covered[vector][0] < issued) begin
      void'(env.msix_covered[vector].pop_front());
      env.msix_cqes[vector]++;
    end
    if (env.msix_sent[vector] >= env.msix_cqes[vector])
      env.fail($sformatf("MSI-X message %0d on vector %0d issued at cycle %0d, with only %0d CQEs written before it",
                         env.msix_sent[vector] + 1, vector, issued, env.msix_cqes[vector]));
    env.msix_sent[vector]++;
    env.note($sformatf("MSI-X message on vector %0d", vector));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 0;
      wready <= 0;
      bvalid <= 0;
      bresp <= 0;
      address_taken = 0;
      data_taken = 0;
      started = 0;
      responding = 0;
    end else begin
      // Only one message may be outstanding, so no address may be offered before the response
      if (response_delay_max > 0 && awvalid && (responding || bvalid))
        env.fail("MSI-X address offered before the previous message's response was taken");

      // Note when the message is first offered
      if (awvalid && !started) begin
        started = 1;
        start_cycle = env.cycle;
      end

      if (awvalid && awready) begin
        if (address_taken || bvalid) env.fail("second MSI-X message before the first one's response");
        address_taken = 1;
        address = awaddr;
      end
      if (wvalid && wready) begin
        data_taken = 1;
        data = wdata;
        if (wstrb != 4'hF) env.fail($sformatf("MSI-X write strobes %0h", wstrb));
      end

      // Respond once both halves are in, after the delay drawn for the message
      if (bvalid && bready) bvalid <= 0;
      if (address_taken && data_taken && !responding) begin
        check_message(address, data, start_cycle);
        responding = 1;
        respond_at = env.cycle;
        if (response_delay_max > 0) respond_at += $urandom_range(0, response_delay_max);
      end
      if (responding && env.cycle >= respond_at) begin
        address_taken = 0;
        data_taken = 0;
        started = 0;
        responding = 0;
        bvalid <= 1;
        bresp <= (error_count > 0) ? RespSlverr : RespOkay;
        if (error_count > 0) error_count--;
      end

      awready <= !address_taken && $urandom_range(0, 99) < ready_percent;
      wready <= !data_taken && $urandom_range(0, 99) < ready_percent;
    end
  end

endmodule
