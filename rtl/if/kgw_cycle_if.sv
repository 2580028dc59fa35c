// Cycle parameters from a port cycle timer

interface kgw_cycle_if;
  import kgw_pkg::*;

  // Operating schedule
  logic running;
  logic [31:0] cycle_time;
  logic [LINEAR_W-1:0] base_time;
  time_t packing_lead;

  // Armed change with its adjusted base time
  logic change_armed;
  logic [31:0] next_cycle_time;
  logic [LINEAR_W-1:0] next_base_time;

  // Schedule restart after a step longer than one cycle
  logic restart;

  modport timer(
      output running,
      output cycle_time,
      output base_time,
      output packing_lead,
      output change_armed,
      output next_cycle_time,
      output next_base_time,
      output restart
  );

  modport follower(
      input running,
      input cycle_time,
      input base_time,
      input packing_lead,
      input change_armed,
      input next_cycle_time,
      input next_base_time,
      input restart
  );
endinterface
