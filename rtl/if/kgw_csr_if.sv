// Unit register port

interface kgw_csr_if;
  import kgw_pkg::*;

  logic req_valid;
  logic req_ready;
  logic req_write;
  logic [CSR_ADDR_W-1:0] req_addr;
  logic [31:0] req_wdata;
  logic resp_valid;
  logic resp_error;
  logic [31:0] resp_rdata;

  modport master(
      output req_valid,
      output req_write,
      output req_addr,
      output req_wdata,
      input req_ready,
      input resp_valid,
      input resp_error,
      input resp_rdata
  );

  modport unit(
      input req_valid,
      input req_write,
      input req_addr,
      input req_wdata,
      output req_ready,
      output resp_valid,
      output resp_error,
      output resp_rdata
  );
endinterface
