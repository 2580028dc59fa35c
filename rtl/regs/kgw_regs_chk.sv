// Register unit checker

module kgw_regs_chk #(
    parameter int unsigned NUM_WINDOWS = 14,
    parameter int unsigned NUM_TABLE_UNITS = 9
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  operational,
    input logic                                  apb_psel,
    input logic                                  apb_penable,
    input logic                                  apb_pready,
    input logic                                  apb_pslverr,
    input logic                                  forward_valid,
    input logic [                           3:0] forward_window,
    input logic                                  forward_write,
    input logic [                           9:0] forward_addr,
    input logic [                          31:0] forward_wdata,
    input logic [                          15:0] window_ready,
    input logic [                          15:0] window_resp_valid,
    input logic                                  forward_waiting,
    input logic                                  port_valid,
    input logic [                           3:0] port_unit,
    input logic                                  port_write,
    input logic [                           5:0] port_table,
    input logic [                          11:0] port_index,
    input logic [                         127:0] port_data,
    input logic [2**$clog2(NUM_TABLE_UNITS)-1:0] unit_ready,
    input logic [           NUM_TABLE_UNITS-1:0] unit_paused,
    input logic                                  pause_request,
    input logic                                  commit_writing,
    input logic                                  commit_busy,
    input logic                                  commit_start,
    input logic [                           4:0] staged_count
);

  logic forward_accept;
  logic port_accept;
  logic [46:0] forward_fields;
  logic [150:0] port_fields;
  logic access_previous;
  logic forward_held;
  logic port_held;
  logic [46:0] forward_fields_previous;
  logic [150:0] port_fields_previous;

  assign forward_accept = forward_valid && window_ready[forward_window];
  assign port_accept = port_valid && unit_ready[port_unit];
  assign forward_fields = {forward_window, forward_write, forward_addr, forward_wdata};
  assign port_fields = {port_unit, port_write, port_table, port_index, port_data};

  // Access phase and waiting requests of the previous clock
  always_ff @(posedge clk) begin
    access_previous <= apb_psel && apb_penable;
    forward_held <= forward_valid && !forward_accept;
    port_held <= port_valid && !port_accept;
    forward_fields_previous <= forward_fields;
    port_fields_previous <= port_fields;
  end

  // APB completion only in an access phase of an operational block
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> access_previous);
  a_ready_single :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);
  a_ready_needs_operational :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(operational) |-> !apb_pready);
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !apb_pready);

  // Forwarded request holds until taken and gets one answer
  a_forward_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    forward_held |-> forward_valid && forward_fields == forward_fields_previous);
  a_forward_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    forward_valid |-> forward_window != '0 && 32'(forward_window) < NUM_WINDOWS);
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    (window_resp_valid & ~16'(1)) != '0 |-> forward_waiting);

  // Table request holds until taken
  a_port_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_held |-> port_valid && port_fields == port_fields_previous);
  a_port_unit :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_valid |-> 32'(port_unit) < NUM_TABLE_UNITS);

  // Staged writes only reach units that are all paused
  a_write_in_pause :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_writing |-> pause_request && unit_paused == '1);
  a_pause_only_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n) pause_request |-> commit_busy);
  a_commit_not_nested :
  assert property (@(posedge clk) disable iff (!rst_n) commit_start |-> !commit_busy);
  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n) staged_count <= 5'd16);

endmodule

bind kgw_regs kgw_regs_chk #(
    .NUM_WINDOWS(NUM_WINDOWS),
    .NUM_TABLE_UNITS(NUM_TABLE_UNITS)
) u_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .operational(operational),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .forward_valid(forward_valid_q),
    .forward_window(forward_window_q),
    .forward_write(forward_write_q),
    .forward_addr(forward_addr_q),
    .forward_wdata(forward_wdata_q),
    .window_ready(window_ready),
    .window_resp_valid(window_resp_valid),
    .forward_waiting(access_state_q == ACCESS_FORWARD_RESPONSE),
    .port_valid(u_table.port_valid_q),
    .port_unit(4'(u_table.port_unit_q)),
    .port_write(u_table.port_write_q),
    .port_table(u_table.port_table_q),
    .port_index(u_table.port_index_q),
    .port_data(u_table.port_data_q),
    .unit_ready(u_table.unit_ready),
    .unit_paused(u_table.unit_paused),
    .pause_request(u_table.pause_q),
    .commit_writing(u_table.port_valid_q && u_table.commit_state_q == u_table.COMMIT_ISSUE),
    .commit_busy(commit_busy),
    .commit_start(commit_start),
    .staged_count(5'(staged_count))
);
