// Egress scheduler unit testbench

module tb;
  import kgw_pkg::*;

  localparam int unsigned PORT = 1;
  localparam longint INCREMENT_NS = 3;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int GATE_LATENCY = 2;
  localparam longint CHANGE_MARGIN_NS = 4096;
  localparam int SETTLE_CLOCKS = 1200;

  // Register offsets
  localparam logic [9:0] REG_STATUS = 10'h00;
  localparam logic [9:0] REG_CYCLE_TIME = 10'h01;
  localparam logic [9:0] REG_BASE_TIME_LOW = 10'h02;
  localparam logic [9:0] REG_BASE_TIME_HIGH = 10'h03;
  localparam logic [9:0] REG_ENTRY_COUNT_0 = 10'h04;
  localparam logic [9:0] REG_HOLD_ADVANCE = 10'h06;
  localparam logic [9:0] REG_RELEASE_ADVANCE = 10'h07;
  localparam logic [9:0] REG_PACKING_LEAD = 10'h08;
  localparam logic [9:0] REG_BYTE_TIME = 10'h09;
  localparam logic [9:0] REG_TIMESTAMP_CORRECTION = 10'h0A;
  localparam logic [9:0] REG_CONFIG_CHANGE = 10'h0B;
  localparam logic [9:0] REG_OPER_CYCLE_TIME = 10'h0C;
  localparam logic [9:0] REG_OPER_BASE_LOW = 10'h0D;
  localparam logic [9:0] REG_OPER_BASE_HIGH = 10'h0E;
  localparam logic [9:0] REG_NEXT_BASE_LOW = 10'h0F;
  localparam logic [9:0] REG_NEXT_BASE_HIGH = 10'h10;
  localparam logic [9:0] REG_TIMESTAMP_STATUS = 10'h11;
  localparam logic [9:0] REG_TIMESTAMP_TAG = 10'h12;
  localparam logic [9:0] REG_TIMESTAMP_LOW = 10'h13;
  localparam logic [9:0] REG_TIMESTAMP_HIGH = 10'h14;
  localparam logic [9:0] REG_TIMESTAMP_POP = 10'h15;
  localparam logic [9:0] REG_TIMESTAMP_LOST = 10'h16;
  localparam logic [9:0] REG_RESTART_COUNT = 10'h17;
  localparam logic [9:0] REG_SLOTS_IN_USE = 10'h18;

  localparam table_id_e GATE_TABLE = (PORT == 0) ? TABLE_GATE_LIST_A : TABLE_GATE_LIST_B;
  localparam table_id_e TC_TABLE = (PORT == 0) ? TABLE_TC_CONFIG_A : TABLE_TC_CONFIG_B;

  logic clk;
  logic rst_n;
  logic operational;
  logic init_done;
  int errors;
  string test_name;
  int unsigned seed;
  longint cycle_number;

  kgw_csr_if csr ();
  kgw_table_if tables ();
  kgw_stat_if stat ();
  kgw_time_if time_bus ();
  kgw_fabric_sink_if fabric_in ();
  kgw_buf_if buffer ();
  kgw_cycle_if cycle ();

  logic [31:0] tx_express_tdata;
  logic [3:0] tx_express_tkeep;
  logic tx_express_tlast;
  logic tx_express_tvalid;
  logic tx_express_tready;
  logic [31:0] tx_preempt_tdata;
  logic [3:0] tx_preempt_tkeep;
  logic tx_preempt_tlast;
  logic tx_preempt_tvalid;
  logic tx_preempt_tready;
  logic hold_request;
  logic [NUM_TC-1:0] gate_state;
  logic [1:0] timestamp_valid;
  logic [1:0][7:0] timestamp_tag;
  logic timestamp_drop_valid;
  logic [7:0] timestamp_drop_tag;

  kgw_egress_sched #(
    .PORT(PORT)
  ) u_dut (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .tables(tables),
    .stat(stat),
    .time_bus(time_bus),
    .fabric_in(fabric_in),
    .buffer(buffer),
    .cycle(cycle),
    .tx_express_tdata(tx_express_tdata),
    .tx_express_tkeep(tx_express_tkeep),
    .tx_express_tlast(tx_express_tlast),
    .tx_express_tvalid(tx_express_tvalid),
    .tx_express_tready(tx_express_tready),
    .tx_preempt_tdata(tx_preempt_tdata),
    .tx_preempt_tkeep(tx_preempt_tkeep),
    .tx_preempt_tlast(tx_preempt_tlast),
    .tx_preempt_tvalid(tx_preempt_tvalid),
    .tx_preempt_tready(tx_preempt_tready),
    .hold_request(hold_request),
    .gate_state(gate_state),
    .timestamp_valid(timestamp_valid),
    .timestamp_tag(timestamp_tag),
    .timestamp_drop_valid(timestamp_drop_valid),
    .timestamp_drop_tag(timestamp_drop_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign operational = init_done;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR: [%0d] %s", cycle_number, message);
    end
  endfunction

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("ERROR: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  always @(posedge clk) begin
    cycle_number <= cycle_number + 1;
  end

  `include "tb_egress_sched_model.svh"
  `include "tb_egress_sched_agents.svh"
  `include "tb_egress_sched_tests.svh"

endmodule
