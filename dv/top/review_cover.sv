// Design review cover points

module review_cover (
  input logic clk,
  input logic rst_n,
  input logic [27:1] rose
);
  timeunit 1ns; timeprecision 1ps;

  // Transmit side, from the scoreboard
  c_replicated_once: cover property (@(posedge clk) disable iff (!rst_n) rose[1]);
  c_offset_zero_on_time: cover property (@(posedge clk) disable iff (!rst_n) rose[2]);
  c_fits_before_swap_close: cover property (@(posedge clk) disable iff (!rst_n) rose[7]);
  c_early_slot_after_past_base: cover property (@(posedge clk) disable iff (!rst_n) rose[8]);
  c_shared_window_offer: cover property (@(posedge clk) disable iff (!rst_n) rose[12]);
  c_class_flows_after_oversize: cover property (@(posedge clk) disable iff (!rst_n) rose[18]);
  c_built_in_earlier_window: cover property (@(posedge clk) disable iff (!rst_n) rose[20]);

  // Buffer and local forwarding, from the tests and their egress model
  c_reservation_below_usage: cover property (@(posedge clk) disable iff (!rst_n) rose[11]);
  c_forward_beside_blocked: cover property (@(posedge clk) disable iff (!rst_n) rose[17]);

  // Receive side, from the receive model
  c_other_link_passed: cover property (@(posedge clk) disable iff (!rst_n) rose[4]);
  c_local_on_arrival: cover property (@(posedge clk) disable iff (!rst_n) rose[6]);
  c_long_container_sent: cover property (@(posedge clk) disable iff (!rst_n) rose[15]);
  c_duplicate_after_step: cover property (@(posedge clk) disable iff (!rst_n) rose[19]);
  c_given_back: cover property (@(posedge clk) disable iff (!rst_n) rose[21]);
  c_limit_drop_beside_delivery: cover property (@(posedge clk) disable iff (!rst_n) rose[23]);
  c_same_id_held: cover property (@(posedge clk) disable iff (!rst_n) rose[24]);
  c_give_back_while_held: cover property (@(posedge clk) disable iff (!rst_n) rose[25]);
  c_launch_kept_over_step: cover property (@(posedge clk) disable iff (!rst_n) rose[26]);
  c_due_over_queue: cover property (@(posedge clk) disable iff (!rst_n) rose[27]);

endmodule
