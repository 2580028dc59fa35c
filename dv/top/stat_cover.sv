// Statistics event cover points

module stat_cover
  import kgw_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        taken,
  input stat_event_t event_data
);

  logic [STAT_COUNTER_W-1:0] counter;

  assign counter = taken ? event_data.counter : '0;

  // Drop reasons of the interface specification, 20 and 21 being reserved
  c_drop_no_rule: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_NO_RULE));
  c_drop_malformed: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_MALFORMED));
  c_drop_policed: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_POLICED));
  c_drop_no_buffer: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_NO_BUFFER));
  c_drop_congested: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_CONGESTED));
  c_drop_expired: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_EXPIRED));
  c_drop_tx_queue_full: cover property (@(posedge clk) disable iff (!rst_n)
    counter == STAT_COUNTER_W'(DROP_TX_QUEUE_FULL));
  c_drop_mac_error: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_MAC_ERROR));
  c_drop_length: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_LENGTH));
  c_drop_filtered: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_FILTERED));
  c_drop_gate_closed: cover property (@(posedge clk) disable iff (!rst_n)
    counter == STAT_COUNTER_W'(DROP_GATE_CLOSED));
  c_drop_meter_red: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_METER_RED));
  c_drop_frer_discard: cover property (@(posedge clk) disable iff (!rst_n)
    counter == STAT_COUNTER_W'(DROP_FRER_DISCARD));
  c_drop_bad_version: cover property (@(posedge clk) disable iff (!rst_n)
    counter == STAT_COUNTER_W'(DROP_BAD_VERSION));
  c_drop_bad_length: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_BAD_LENGTH));
  c_drop_bad_count: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_BAD_COUNT));
  c_drop_bad_dlc: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_BAD_DLC));
  c_drop_truncated: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_TRUNCATED));
  c_drop_oversize: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_OVERSIZE));
  c_drop_launch_range: cover property (@(posedge clk) disable iff (!rst_n)
    counter == STAT_COUNTER_W'(DROP_LAUNCH_RANGE));
  c_drop_time_step: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_COUNTER_W'(DROP_TIME_STEP));

  // Launch already past when the frame reaches CAN egress
  c_launch_past_on_arrival: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_LATE);

  // Status for a handover the block no longer holds
  c_stale_status: cover property (@(posedge clk) disable iff (!rst_n) counter == STAT_STALE_STATUS);

endmodule

// Watch every event the collector takes, in the top-level testbench only
bind kgw_stats stat_cover u_stat_cover (
  .clk(clk),
  .rst_n(rst_n),
  .taken(intake_taken),
  .event_data(granted_event)
);
