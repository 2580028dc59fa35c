// CAN egress with flat ports for equivalence checks

module kgw_can_egress_flat
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,
  input  logic                             operational,
  output logic                             init_done,
  input  logic                             csr_req_valid,
  output logic                             csr_req_ready,
  input  logic                             csr_req_write,
  input  logic [CSR_ADDR_W-1:0]            csr_req_addr,
  input  logic [31:0]                      csr_req_wdata,
  output logic                             csr_resp_valid,
  output logic                             csr_resp_error,
  output logic [31:0]                      csr_resp_rdata,
  output logic                             stat_valid,
  input  logic                             stat_ready,
  output stat_event_t                      stat_event_data,
  input  logic [LINEAR_W-1:0]              time_linear_ns,
  input  logic [FRAC_W-1:0]                time_fraction,
  input  logic [SECONDS_W-1:0]             time_seconds,
  input  logic [NANOS_W-1:0]               time_nanos,
  input  time_t                            time_monotonic_ns,
  input  logic                             time_step_valid,
  input  logic [LINEAR_W-1:0]              time_step_offset,
  input  logic [NUM_VCS-1:0]               fabric_valid,
  output logic [NUM_VCS-1:0]               fabric_ready,
  input  flit_t [NUM_VCS-1:0]              fabric_flit,
  output logic                             alloc_valid,
  input  logic                             alloc_ready,
  output account_t                         alloc_account,
  input  logic                             alloc_resp_valid,
  input  logic                             alloc_resp_ok,
  input  cell_t                            alloc_resp_handle,
  output logic                             write_valid,
  input  logic                             write_ready,
  output cell_t                            write_handle,
  output logic [CELL_BITS-1:0]             write_data,
  output logic                             read_valid,
  input  logic                             read_ready,
  output cell_t                            read_handle,
  input  logic                             read_resp_valid,
  input  logic [CELL_BITS-1:0]             read_resp_data,
  output logic                             link_write_valid,
  input  logic                             link_write_ready,
  output cell_t                            link_write_handle,
  output cell_t                            link_write_next,
  output logic                             link_read_valid,
  input  logic                             link_read_ready,
  output cell_t                            link_read_handle,
  input  logic                             link_resp_valid,
  input  cell_t                            link_resp_next,
  output logic                             free_valid,
  input  logic                             free_ready,
  output cell_t                            free_handle,
  output logic [NUM_CAN-1:0]               can_tx_valid,
  input  logic [NUM_CAN-1:0]               can_tx_ready,
  output logic [NUM_CAN-1:0]               can_tx_first,
  output logic [NUM_CAN-1:0]               can_tx_last,
  output logic [NUM_CAN-1:0][31:0]         can_tx_data,
  output logic [NUM_CAN-1:0][CAN_ID_W-1:0] can_tx_id,
  output logic [NUM_CAN-1:0]               can_tx_ide,
  output logic [NUM_CAN-1:0]               can_tx_fdf,
  output logic [NUM_CAN-1:0]               can_tx_brs,
  output logic [NUM_CAN-1:0]               can_tx_esi,
  output logic [NUM_CAN-1:0][DLC_W-1:0]    can_tx_dlc,
  output logic [NUM_CAN-1:0][TX_TAG_W-1:0] can_tx_tag,
  input  logic [NUM_CAN-1:0]               can_tx_status_valid,
  input  logic [NUM_CAN-1:0][TX_TAG_W-1:0] can_tx_status_tag,
  input  logic [NUM_CAN-1:0]               can_tx_status_done,
  output logic [NUM_CAN-1:0]               can_tx_abort_request
);

  kgw_csr_if csr ();
  kgw_stat_if stat ();
  kgw_time_if time_bus ();
  kgw_fabric_sink_if fabric_in ();
  kgw_buf_if buffer ();

  // Flatten the register port
  assign csr.req_valid = csr_req_valid;
  assign csr.req_write = csr_req_write;
  assign csr.req_addr = csr_req_addr;
  assign csr.req_wdata = csr_req_wdata;
  assign csr_req_ready = csr.req_ready;
  assign csr_resp_valid = csr.resp_valid;
  assign csr_resp_error = csr.resp_error;
  assign csr_resp_rdata = csr.resp_rdata;

  // Flatten the statistics, time and fabric ports
  assign stat_valid = stat.valid;
  assign stat_event_data = stat.event_data;
  assign stat.ready = stat_ready;
  assign time_bus.linear_ns = time_linear_ns;
  assign time_bus.fraction = time_fraction;
  assign time_bus.seconds = time_seconds;
  assign time_bus.nanos = time_nanos;
  assign time_bus.monotonic_ns = time_monotonic_ns;
  assign time_bus.step_valid = time_step_valid;
  assign time_bus.step_offset = time_step_offset;
  assign fabric_in.valid = fabric_valid;
  assign fabric_in.flit = fabric_flit;
  assign fabric_ready = fabric_in.ready;

  // Flatten the cell port
  assign alloc_valid = buffer.alloc_valid;
  assign alloc_account = buffer.alloc_account;
  assign buffer.alloc_ready = alloc_ready;
  assign buffer.alloc_resp_valid = alloc_resp_valid;
  assign buffer.alloc_resp_ok = alloc_resp_ok;
  assign buffer.alloc_resp_handle = alloc_resp_handle;
  assign write_valid = buffer.write_valid;
  assign write_handle = buffer.write_handle;
  assign write_data = buffer.write_data;
  assign buffer.write_ready = write_ready;
  assign read_valid = buffer.read_valid;
  assign read_handle = buffer.read_handle;
  assign buffer.read_ready = read_ready;
  assign buffer.read_resp_valid = read_resp_valid;
  assign buffer.read_resp_data = read_resp_data;
  assign link_write_valid = buffer.link_write_valid;
  assign link_write_handle = buffer.link_write_handle;
  assign link_write_next = buffer.link_write_next;
  assign buffer.link_write_ready = link_write_ready;
  assign link_read_valid = buffer.link_read_valid;
  assign link_read_handle = buffer.link_read_handle;
  assign buffer.link_read_ready = link_read_ready;
  assign buffer.link_resp_valid = link_resp_valid;
  assign buffer.link_resp_next = link_resp_next;
  assign free_valid = buffer.free_valid;
  assign free_handle = buffer.free_handle;
  assign buffer.free_ready = free_ready;

  kgw_can_egress u_egress (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .init_done(init_done),
    .csr(csr),
    .stat(stat),
    .time_bus(time_bus),
    .fabric_in(fabric_in),
    .buffer(buffer),
    .can_tx_valid(can_tx_valid),
    .can_tx_ready(can_tx_ready),
    .can_tx_first(can_tx_first),
    .can_tx_last(can_tx_last),
    .can_tx_data(can_tx_data),
    .can_tx_id(can_tx_id),
    .can_tx_ide(can_tx_ide),
    .can_tx_fdf(can_tx_fdf),
    .can_tx_brs(can_tx_brs),
    .can_tx_esi(can_tx_esi),
    .can_tx_dlc(can_tx_dlc),
    .can_tx_tag(can_tx_tag),
    .can_tx_status_valid(can_tx_status_valid),
    .can_tx_status_tag(can_tx_status_tag),
    .can_tx_status_done(can_tx_status_done),
    .can_tx_abort_request(can_tx_abort_request)
  );

endmodule
