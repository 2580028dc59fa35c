// Buffer manager client port

interface kgw_buf_if;
  import kgw_pkg::*;

  // Allocate one cell for an account
  logic alloc_valid;
  logic alloc_ready;
  account_t alloc_account;
  logic alloc_resp_valid;
  logic alloc_resp_ok;
  cell_t alloc_resp_handle;

  // Write one whole cell
  logic write_valid;
  logic write_ready;
  cell_t write_handle;
  logic [CELL_BITS-1:0] write_data;

  // Read one whole cell
  logic read_valid;
  logic read_ready;
  cell_t read_handle;
  logic read_resp_valid;
  logic [CELL_BITS-1:0] read_resp_data;

  // Link RAM next pointer
  logic link_write_valid;
  logic link_write_ready;
  cell_t link_write_handle;
  cell_t link_write_next;
  logic link_read_valid;
  logic link_read_ready;
  cell_t link_read_handle;
  logic link_resp_valid;
  cell_t link_resp_next;

  // Free one cell
  logic free_valid;
  logic free_ready;
  cell_t free_handle;

  modport client(
      output alloc_valid,
      output alloc_account,
      input alloc_ready,
      input alloc_resp_valid,
      input alloc_resp_ok,
      input alloc_resp_handle,
      output write_valid,
      output write_handle,
      output write_data,
      input write_ready,
      output read_valid,
      output read_handle,
      input read_ready,
      input read_resp_valid,
      input read_resp_data,
      output link_write_valid,
      output link_write_handle,
      output link_write_next,
      input link_write_ready,
      output link_read_valid,
      output link_read_handle,
      input link_read_ready,
      input link_resp_valid,
      input link_resp_next,
      output free_valid,
      output free_handle,
      input free_ready
  );

  modport manager(
      input alloc_valid,
      input alloc_account,
      output alloc_ready,
      output alloc_resp_valid,
      output alloc_resp_ok,
      output alloc_resp_handle,
      input write_valid,
      input write_handle,
      input write_data,
      output write_ready,
      input read_valid,
      input read_handle,
      output read_ready,
      output read_resp_valid,
      output read_resp_data,
      input link_write_valid,
      input link_write_handle,
      input link_write_next,
      output link_write_ready,
      input link_read_valid,
      input link_read_handle,
      output link_read_ready,
      output link_resp_valid,
      output link_resp_next,
      input free_valid,
      input free_handle,
      output free_ready
  );

  modport monitor(
      input alloc_valid,
      input alloc_account,
      input alloc_ready,
      input alloc_resp_valid,
      input alloc_resp_ok,
      input alloc_resp_handle,
      input write_valid,
      input write_handle,
      input write_data,
      input write_ready,
      input read_valid,
      input read_handle,
      input read_ready,
      input read_resp_valid,
      input read_resp_data,
      input link_write_valid,
      input link_write_handle,
      input link_write_next,
      input link_write_ready,
      input link_read_valid,
      input link_read_handle,
      input link_read_ready,
      input link_resp_valid,
      input link_resp_next,
      input free_valid,
      input free_handle,
      input free_ready
  );
endinterface
