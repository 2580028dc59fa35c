// CAN egress statistics check

module can_egress_stat_check
  import kgw_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input logic        stat_valid,
  input logic        stat_ready,
  input stat_event_t stat_event
);

  // Only a frame for channel 6 or 7 is counted past the last channel
  a_spare_index_malformed: assert property (@(posedge clk) disable iff (!rst_n)
    stat_valid && stat_ready && stat_event.index >= STREAM_W'(NUM_CAN)
    |-> stat_event.counter == STAT_COUNTER_W'(DROP_MALFORMED))
  else $error("statistics event at index %0d with counter %0d, where only DROP_MALFORMED belongs",
              stat_event.index, stat_event.counter);

endmodule

bind kgw_can_egress can_egress_stat_check u_stat_check (
  .clk(clk),
  .rst_n(rst_n),
  .stat_valid(stat.valid),
  .stat_ready(stat.ready),
  .stat_event(stat.event_data)
);
