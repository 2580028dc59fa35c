// CAN egress checker

module kgw_can_egress_chk
  import kgw_pkg::*;
  import kgw_can_egress_pkg::*;
(
  input logic                               clk,
  input logic                               rst_n,
  input logic                               operational,
  input logic                               init_done,
  input logic [NUM_VCS-1:0]                 fabric_ready,
  input logic [NUM_CAN-1:0]                 can_tx_valid,
  input logic [NUM_CAN-1:0]                 can_tx_ready,
  input logic [NUM_CAN-1:0]                 can_tx_first,
  input logic [NUM_CAN-1:0]                 can_tx_last,
  input logic [NUM_CAN-1:0][31:0]           can_tx_data,
  input logic [NUM_CAN-1:0][CAN_ID_W-1:0]   can_tx_id,
  input logic [NUM_CAN-1:0][TX_TAG_W-1:0]   can_tx_tag,
  input logic [NUM_CAN-1:0][HELD_W-1:0]     held_count,
  input logic                               stat_valid,
  input logic                               stat_ready,
  input stat_event_t                        stat_event,
  input logic                               free_valid,
  input logic                               free_ready,
  input cell_t                              free_handle,
  input logic                               read_valid,
  input logic                               read_ready,
  input logic                               csr_req_valid,
  input logic                               csr_req_ready,
  input logic                               csr_resp_valid
);

  // Sweep ends within the block budget
  a_sweep_bound: assert property (@(posedge clk) $rose(rst_n) |-> ##[0:INIT_SWEEP_CYCLES] init_done);

  // Nothing moves before the block is operational
  a_fabric_idle: assert property (@(posedge clk) disable iff (!rst_n) |fabric_ready |-> operational);
  a_tx_idle: assert property (@(posedge clk) disable iff (!rst_n) |can_tx_valid |-> operational);
  a_csr_idle: assert property (@(posedge clk) disable iff (!rst_n) csr_req_ready |-> operational);

  // Register answers follow an accepted request
  a_csr_answer: assert property (@(posedge clk) disable iff (!rst_n) csr_req_valid && csr_req_ready |=> csr_resp_valid);
  a_csr_one_at_a_time: assert property (@(posedge clk) disable iff (!rst_n) csr_resp_valid |-> !csr_req_ready);

  // Held statistics event, free and read stay stable
  a_stat_stable: assert property (@(posedge clk) disable iff (!rst_n) stat_valid && !stat_ready |=> stat_valid && $stable(stat_event));
  a_free_stable: assert property (@(posedge clk) disable iff (!rst_n) free_valid && !free_ready |=> free_valid && $stable(free_handle));
  a_read_stable: assert property (@(posedge clk) disable iff (!rst_n) read_valid && !read_ready |=> read_valid);

  for (genvar c = 0; c < NUM_CAN; c++) begin : g_channel
    // Offered beats are held until taken
    a_tx_stable: assert property (@(posedge clk) disable iff (!rst_n)
      can_tx_valid[c] && !can_tx_ready[c] |=> can_tx_valid[c] && $stable(can_tx_first[c]) && $stable(can_tx_last[c]) &&
      $stable(can_tx_data[c]) && $stable(can_tx_id[c]) && $stable(can_tx_tag[c]));

    // The store never overflows
    a_store_bound: assert property (@(posedge clk) disable iff (!rst_n) held_count[c] <= HELD_W'(STORE_DEPTH));
  end

endmodule

bind kgw_can_egress kgw_can_egress_chk u_can_egress_chk (
  .clk(clk),
  .rst_n(rst_n),
  .operational(operational),
  .init_done(init_done),
  .fabric_ready(fabric_in.ready),
  .can_tx_valid(can_tx_valid),
  .can_tx_ready(can_tx_ready),
  .can_tx_first(can_tx_first),
  .can_tx_last(can_tx_last),
  .can_tx_data(can_tx_data),
  .can_tx_id(can_tx_id),
  .can_tx_tag(can_tx_tag),
  .held_count(held_count),
  .stat_valid(stat.valid),
  .stat_ready(stat.ready),
  .stat_event(stat.event_data),
  .free_valid(buffer.free_valid),
  .free_ready(buffer.free_ready),
  .free_handle(buffer.free_handle),
  .read_valid(buffer.read_valid),
  .read_ready(buffer.read_ready),
  .csr_req_valid(csr.req_valid),
  .csr_req_ready(csr.req_ready),
  .csr_resp_valid(csr.resp_valid)
);
