// Netlist reset from unknown state

module tb;

  import kgw_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int SWEEP_CYCLES = 2112;
  localparam int AFTER_SWEEP_CYCLES = 500;
  localparam int CHECK_CYCLES = SWEEP_CYCLES + AFTER_SWEEP_CYCLES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Inputs held idle
  logic [NUM_CAN-1:0] can_rx_valid = '0;
  logic [NUM_CAN-1:0] can_rx_first = '0;
  logic [NUM_CAN-1:0] can_rx_last = '0;
  logic [NUM_CAN-1:0][31:0] can_rx_data = '0;
  logic [NUM_CAN-1:0][CAN_ID_W-1:0] can_rx_id = '0;
  logic [NUM_CAN-1:0] can_rx_ide = '0;
  logic [NUM_CAN-1:0] can_rx_fdf = '0;
  logic [NUM_CAN-1:0] can_rx_brs = '0;
  logic [NUM_CAN-1:0] can_rx_esi = '0;
  logic [NUM_CAN-1:0][DLC_W-1:0] can_rx_dlc = '0;
  logic [NUM_CAN-1:0][31:0] can_rx_timestamp = '0;
  logic [NUM_CAN-1:0] can_tx_ready = '1;
  logic [NUM_CAN-1:0] can_tx_status_valid = '0;
  logic [NUM_CAN-1:0][TX_TAG_W-1:0] can_tx_status_tag = '0;
  logic [NUM_CAN-1:0] can_tx_status_done = '0;
  logic [NUM_PORTS-1:0] eth_tx_express_tready = '1;
  logic [NUM_PORTS-1:0] eth_tx_preempt_tready = '1;
  logic [NUM_PORTS-1:0][31:0] eth_rx_express_tdata = '0;
  logic [NUM_PORTS-1:0][3:0] eth_rx_express_tkeep = '0;
  logic [NUM_PORTS-1:0] eth_rx_express_tlast = '0;
  logic [NUM_PORTS-1:0] eth_rx_express_tuser = '0;
  logic [NUM_PORTS-1:0] eth_rx_express_tvalid = '0;
  logic [NUM_PORTS-1:0][31:0] eth_rx_preempt_tdata = '0;
  logic [NUM_PORTS-1:0][3:0] eth_rx_preempt_tkeep = '0;
  logic [NUM_PORTS-1:0] eth_rx_preempt_tlast = '0;
  logic [NUM_PORTS-1:0] eth_rx_preempt_tuser = '0;
  logic [NUM_PORTS-1:0] eth_rx_preempt_tvalid = '0;
  logic [31:0] host_in_tdata = '0;
  logic [3:0] host_in_tkeep = '0;
  logic host_in_tlast = 1'b0;
  logic host_in_tvalid = 1'b0;
  logic host_out_tready = 1'b1;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [15:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;

  // Control outputs under check
  logic [NUM_CAN-1:0] can_rx_ready;
  logic [NUM_CAN-1:0] can_tx_valid;
  logic [NUM_CAN-1:0] can_tx_first;
  logic [NUM_CAN-1:0] can_tx_last;
  logic [NUM_CAN-1:0] can_tx_abort_request;
  logic [NUM_PORTS-1:0] eth_tx_express_tlast;
  logic [NUM_PORTS-1:0] eth_tx_express_tvalid;
  logic [NUM_PORTS-1:0] eth_tx_preempt_tlast;
  logic [NUM_PORTS-1:0] eth_tx_preempt_tvalid;
  logic [NUM_PORTS-1:0] eth_rx_express_tready;
  logic [NUM_PORTS-1:0] eth_rx_preempt_tready;
  logic [NUM_PORTS-1:0] eth_hold_request;
  logic host_in_tready;
  logic host_out_tlast;
  logic host_out_tvalid;
  logic apb_pready;
  logic apb_pslverr;
  logic pulse_out;
  logic irq;

  // Data outputs, not checked
  logic [NUM_CAN-1:0][31:0] can_tx_data;
  logic [NUM_CAN-1:0][CAN_ID_W-1:0] can_tx_id;
  logic [NUM_CAN-1:0] can_tx_ide;
  logic [NUM_CAN-1:0] can_tx_fdf;
  logic [NUM_CAN-1:0] can_tx_brs;
  logic [NUM_CAN-1:0] can_tx_esi;
  logic [NUM_CAN-1:0][DLC_W-1:0] can_tx_dlc;
  logic [NUM_CAN-1:0][TX_TAG_W-1:0] can_tx_tag;
  logic [NUM_PORTS-1:0][31:0] eth_tx_express_tdata;
  logic [NUM_PORTS-1:0][3:0] eth_tx_express_tkeep;
  logic [NUM_PORTS-1:0][31:0] eth_tx_preempt_tdata;
  logic [NUM_PORTS-1:0][3:0] eth_tx_preempt_tkeep;
  logic [31:0] host_out_tdata;
  logic [3:0] host_out_tkeep;
  logic [31:0] apb_prdata;
  logic [31:0] time_ns;

  kgw_top u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .can_rx_valid(can_rx_valid),
    .can_rx_ready(can_rx_ready),
    .can_rx_first(can_rx_first),
    .can_rx_last(can_rx_last),
    .can_rx_data(can_rx_data),
    .can_rx_id(can_rx_id),
    .can_rx_ide(can_rx_ide),
    .can_rx_fdf(can_rx_fdf),
    .can_rx_brs(can_rx_brs),
    .can_rx_esi(can_rx_esi),
    .can_rx_dlc(can_rx_dlc),
    .can_rx_timestamp(can_rx_timestamp),
    .can_tx_valid(can_tx_valid),
    .can_tx_ready(can_tx_ready),
    .can_tx_first(can_tx_first),
    .can_tx_last(can_tx_last),
    .can_tx_data(can_tx_data),
    .can_tx_id(can_tx_id),
    .can_tx_ide(can_tx_ide),
    .can_tx_fdf(can_tx_fdf),
    .can_tx_brs(can_tx_brs),
    .can_tx_esi(can_tx_esi),
    .can_tx_dlc(can_tx_dlc),
    .can_tx_tag(can_tx_tag),
    .can_tx_status_valid(can_tx_status_valid),
    .can_tx_status_tag(can_tx_status_tag),
    .can_tx_status_done(can_tx_status_done),
    .can_tx_abort_request(can_tx_abort_request),
    .eth_tx_express_tdata(eth_tx_express_tdata),
    .eth_tx_express_tkeep(eth_tx_express_tkeep),
    .eth_tx_express_tlast(eth_tx_express_tlast),
    .eth_tx_express_tvalid(eth_tx_express_tvalid),
    .eth_tx_express_tready(eth_tx_express_tready),
    .eth_tx_preempt_tdata(eth_tx_preempt_tdata),
    .eth_tx_preempt_tkeep(eth_tx_preempt_tkeep),
    .eth_tx_preempt_tlast(eth_tx_preempt_tlast),
    .eth_tx_preempt_tvalid(eth_tx_preempt_tvalid),
    .eth_tx_preempt_tready(eth_tx_preempt_tready),
    .eth_rx_express_tdata(eth_rx_express_tdata),
    .eth_rx_express_tkeep(eth_rx_express_tkeep),
    .eth_rx_express_tlast(eth_rx_express_tlast),
    .eth_rx_express_tuser(eth_rx_express_tuser),
    .eth_rx_express_tvalid(eth_rx_express_tvalid),
    .eth_rx_express_tready(eth_rx_express_tready),
    .eth_rx_preempt_tdata(eth_rx_preempt_tdata),
    .eth_rx_preempt_tkeep(eth_rx_preempt_tkeep),
    .eth_rx_preempt_tlast(eth_rx_preempt_tlast),
    .eth_rx_preempt_tuser(eth_rx_preempt_tuser),
    .eth_rx_preempt_tvalid(eth_rx_preempt_tvalid),
    .eth_rx_preempt_tready(eth_rx_preempt_tready),
    .eth_hold_request(eth_hold_request),
    .host_in_tdata(host_in_tdata),
    .host_in_tkeep(host_in_tkeep),
    .host_in_tlast(host_in_tlast),
    .host_in_tvalid(host_in_tvalid),
    .host_in_tready(host_in_tready),
    .host_out_tdata(host_out_tdata),
    .host_out_tkeep(host_out_tkeep),
    .host_out_tlast(host_out_tlast),
    .host_out_tvalid(host_out_tvalid),
    .host_out_tready(host_out_tready),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pprot(apb_pprot),
    .apb_prdata(apb_prdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .time_ns(time_ns),
    .pulse_out(pulse_out),
    .irq(irq)
  );

  always #1500 clk = ~clk;

  int unsigned unknown_count = 0;
  int sweep_end = -1;

  // Report one unknown control output
  task automatic check_known(string name, logic [NUM_CAN-1:0] value, int width, int cycle);
    for (int i = 0; i < width; i++) begin
      if ($isunknown(value[i])) begin
        unknown_count++;
        if (unknown_count <= 50) begin
          $display("reset_x: %s[%0d] unknown %0d cycles after reset", name, i, cycle);
        end
      end
    end
  endtask

  // Check every control output in one cycle
  task automatic check_controls(int cycle);
    check_known("can_rx_ready", can_rx_ready, NUM_CAN, cycle);
    check_known("can_tx_valid", can_tx_valid, NUM_CAN, cycle);
    check_known("can_tx_first", can_tx_first, NUM_CAN, cycle);
    check_known("can_tx_last", can_tx_last, NUM_CAN, cycle);
    check_known("can_tx_abort_request", can_tx_abort_request, NUM_CAN, cycle);
    check_known("eth_tx_express_tvalid", NUM_CAN'(eth_tx_express_tvalid), NUM_PORTS, cycle);
    check_known("eth_tx_express_tlast", NUM_CAN'(eth_tx_express_tlast), NUM_PORTS, cycle);
    check_known("eth_tx_preempt_tvalid", NUM_CAN'(eth_tx_preempt_tvalid), NUM_PORTS, cycle);
    check_known("eth_tx_preempt_tlast", NUM_CAN'(eth_tx_preempt_tlast), NUM_PORTS, cycle);
    check_known("eth_rx_express_tready", NUM_CAN'(eth_rx_express_tready), NUM_PORTS, cycle);
    check_known("eth_rx_preempt_tready", NUM_CAN'(eth_rx_preempt_tready), NUM_PORTS, cycle);
    check_known("eth_hold_request", NUM_CAN'(eth_hold_request), NUM_PORTS, cycle);
    check_known("host_in_tready", NUM_CAN'(host_in_tready), 1, cycle);
    check_known("host_out_tvalid", NUM_CAN'(host_out_tvalid), 1, cycle);
    check_known("host_out_tlast", NUM_CAN'(host_out_tlast), 1, cycle);
    check_known("apb_pready", NUM_CAN'(apb_pready), 1, cycle);
    check_known("apb_pslverr", NUM_CAN'(apb_pslverr), 1, cycle);
    check_known("pulse_out", NUM_CAN'(pulse_out), 1, cycle);
    check_known("irq", NUM_CAN'(irq), 1, cycle);
  endtask

  initial begin
    $display("reset_x: reset held for %0d cycles from unknown state", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #100 rst_n = 1'b1;

    // Sample the outputs at each falling edge, and note when the sweep releases the receive ports
    $display("reset_x: checking 19 control outputs for %0d cycles", CHECK_CYCLES);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls(cycle);
      if (sweep_end < 0 && eth_rx_express_tready === '1) begin
        sweep_end = cycle;
        $display("reset_x: init sweep over, eth_rx_express_tready high at cycle %0d", cycle);
      end
      if (cycle % 500 == 0) $display("reset_x: cycle %0d, %0d unknown so far", cycle, unknown_count);
    end

    // Require a whole sampled stretch after the sweep
    if (sweep_end < 0 || sweep_end > SWEEP_CYCLES) begin
      $error("reset_x: the init sweep did not end within %0d cycles", SWEEP_CYCLES);
      $display("TEST FAILED");
    end else if (unknown_count != 0) begin
      $error("reset_x: %0d unknown control output samples", unknown_count);
      $display("TEST FAILED");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
