// Table access bus

interface kgw_table_if;
  import kgw_pkg::*;

  // Indirect table access
  logic req_valid;
  logic req_ready;
  logic req_write;
  table_id_e req_table;
  logic [TABLE_INDEX_W-1:0] req_index;
  logic [TABLE_DATA_W-1:0] req_data;
  logic resp_valid;
  logic resp_error;
  logic [TABLE_DATA_W-1:0] resp_data;

  // Commit pause handshake
  logic pause_request;
  logic paused;

  modport master(
      output req_valid,
      output req_write,
      output req_table,
      output req_index,
      output req_data,
      input req_ready,
      input resp_valid,
      input resp_error,
      input resp_data,
      output pause_request,
      input paused
  );

  modport unit(
      input req_valid,
      input req_write,
      input req_table,
      input req_index,
      input req_data,
      output req_ready,
      output resp_valid,
      output resp_error,
      output resp_data,
      input pause_request,
      output paused
  );
endinterface
