// Time base local definitions

package kgw_time_base_pkg;
  import kgw_pkg::*;

  // Programmed widths and values
  localparam int unsigned INCREMENT_W = 8;
  localparam int unsigned STEP_SECONDS_W = 32;
  localparam logic [NANOS_W-1:0] NS_PER_SECOND = NANOS_W'(1_000_000_000);
  localparam logic [INCREMENT_W-1:0] INCREMENT_RESET = INCREMENT_W'(3);

  // Set and step sequence
  typedef enum logic [2:0] {
    PHASE_IDLE,
    PHASE_SET_SCALE,
    PHASE_SET_LOAD,
    PHASE_SET_APPLY,
    PHASE_STEP_SCALE,
    PHASE_STEP_LOAD
  } phase_e;

endpackage
