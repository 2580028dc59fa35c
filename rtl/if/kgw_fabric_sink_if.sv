// Fabric sink port

interface kgw_fabric_sink_if;
  import kgw_pkg::*;

  // One lane per virtual channel
  logic  [NUM_VCS-1:0] valid;
  logic  [NUM_VCS-1:0] ready;
  flit_t [NUM_VCS-1:0] flit;

  modport fabric(
      output valid,
      output flit,
      input ready
  );

  modport consumer(
      input valid,
      input flit,
      output ready
  );

  modport monitor(
      input valid,
      input flit,
      input ready
  );
endinterface
