// Record writer with flat ports for equivalence checks

module kgw_can_ingress_writer_flat
  import kgw_pkg::*;
  import kgw_can_ingress_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          verdict_push,
  input  verdict_t                      verdict_data,
  output logic                          verdict_pop,
  output logic [OCCUPANCY_W-1:0]        verdict_level,
  output logic [NUM_CAN-1:0]            read_enable,
  output logic [WORD_INDEX_W-1:0]       read_offset,
  input  logic [NUM_CAN-1:0][31:0]      read_data,
  output logic [NUM_CAN-1:0]            release_valid,
  output logic [WORD_COUNT_W-1:0]       release_words,
  output logic                          alloc_valid,
  input  logic                          alloc_ready,
  output account_t                      alloc_account,
  input  logic                          alloc_resp_valid,
  input  logic                          alloc_resp_ok,
  input  cell_t                         alloc_resp_handle,
  output logic                          write_valid,
  input  logic                          write_ready,
  output cell_t                         write_handle,
  output logic [CELL_BITS-1:0]          write_data,
  output logic                          read_valid,
  input  logic                          read_ready,
  output cell_t                         read_handle,
  input  logic                          read_resp_valid,
  input  logic [CELL_BITS-1:0]          read_resp_data,
  output logic                          link_write_valid,
  input  logic                          link_write_ready,
  output cell_t                         link_write_handle,
  output cell_t                         link_write_next,
  output logic                          link_read_valid,
  input  logic                          link_read_ready,
  output cell_t                         link_read_handle,
  input  logic                          link_resp_valid,
  input  cell_t                         link_resp_next,
  output logic                          free_valid,
  input  logic                          free_ready,
  output cell_t                         free_handle,
  output logic                          sched_push,
  input  logic                          sched_ready,
  output logic                          be_push,
  input  logic                          be_ready,
  output packet_t                       packet,
  output logic                          report_push,
  input  logic                          report_ready,
  output report_t                       report
);

  kgw_buf_if buffer ();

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

  kgw_can_ingress_writer u_writer (
    .clk(clk),
    .rst_n(rst_n),
    .verdict_push(verdict_push),
    .verdict_data(verdict_data),
    .verdict_pop(verdict_pop),
    .verdict_level(verdict_level),
    .read_enable(read_enable),
    .read_offset(read_offset),
    .read_data(read_data),
    .release_valid(release_valid),
    .release_words(release_words),
    .buffer(buffer),
    .sched_push(sched_push),
    .sched_ready(sched_ready),
    .be_push(be_push),
    .be_ready(be_ready),
    .packet(packet),
    .report_push(report_push),
    .report_ready(report_ready),
    .report(report)
  );

endmodule
