// Time distribution

interface kgw_time_if;
  import kgw_pkg::*;

  // Linear and PTP views, stepped together
  logic [LINEAR_W-1:0] linear_ns;
  logic [FRAC_W-1:0] fraction;
  logic [SECONDS_W-1:0] seconds;
  logic [NANOS_W-1:0] nanos;

  // Free-running count, advanced like the time but never stepped
  time_t monotonic_ns;

  // Applied step, valid for one clock
  logic step_valid;
  logic [LINEAR_W-1:0] step_offset;

  modport source(
      output linear_ns,
      output fraction,
      output seconds,
      output nanos,
      output monotonic_ns,
      output step_valid,
      output step_offset
  );

  modport sink(
      input linear_ns,
      input fraction,
      input seconds,
      input nanos,
      input monotonic_ns,
      input step_valid,
      input step_offset
  );
endinterface
