// Statistics event port

interface kgw_stat_if;
  import kgw_pkg::*;

  logic valid;
  logic ready;
  stat_event_t event_data;

  modport reporter(
      output valid,
      output event_data,
      input ready
  );

  modport collector(
      input valid,
      input event_data,
      output ready
  );
endinterface
