// Record writer against its faulty copy

module kgw_can_ingress_writer_miter
  import kgw_pkg::*;
  import kgw_can_ingress_pkg::*;
(
  input logic                     clk,
  input logic                     rst_n,
  input logic                     verdict_push,
  input verdict_t                 verdict_data,
  input logic [NUM_CAN-1:0][31:0] read_data,
  input logic                     alloc_ready,
  input logic                     alloc_resp_valid,
  input logic                     alloc_resp_ok,
  input cell_t                    alloc_resp_handle,
  input logic                     write_ready,
  input logic                     read_ready,
  input logic                     read_resp_valid,
  input logic [CELL_BITS-1:0]     read_resp_data,
  input logic                     link_write_ready,
  input logic                     link_read_ready,
  input logic                     link_resp_valid,
  input cell_t                    link_resp_next,
  input logic                     free_ready,
  input logic                     sched_ready,
  input logic                     be_ready,
  input logic                     report_ready
);

  typedef struct packed {
    logic                   verdict_pop;
    logic [OCCUPANCY_W-1:0] verdict_level;
    logic [NUM_CAN-1:0]     read_enable;
    logic [WORD_INDEX_W-1:0] read_offset;
    logic [NUM_CAN-1:0]     release_valid;
    logic [WORD_COUNT_W-1:0] release_words;
    logic                   alloc_valid;
    account_t               alloc_account;
    logic                   write_valid;
    cell_t                  write_handle;
    logic [CELL_BITS-1:0]   write_data;
    logic                   read_valid;
    cell_t                  read_handle;
    logic                   link_write_valid;
    cell_t                  link_write_handle;
    cell_t                  link_write_next;
    logic                   link_read_valid;
    cell_t                  link_read_handle;
    logic                   free_valid;
    cell_t                  free_handle;
    logic                   sched_push;
    logic                   be_push;
    packet_t                packet;
    logic                   report_push;
    report_t                report;
  } outputs_t;

  outputs_t gold_out;
  outputs_t gate_out;

  kgw_buf_if gold_buffer ();
  kgw_buf_if gate_buffer ();

  // Drive both copies from the same inputs
  assign gold_buffer.alloc_ready = alloc_ready;
  assign gold_buffer.alloc_resp_valid = alloc_resp_valid;
  assign gold_buffer.alloc_resp_ok = alloc_resp_ok;
  assign gold_buffer.alloc_resp_handle = alloc_resp_handle;
  assign gold_buffer.write_ready = write_ready;
  assign gold_buffer.read_ready = read_ready;
  assign gold_buffer.read_resp_valid = read_resp_valid;
  assign gold_buffer.read_resp_data = read_resp_data;
  assign gold_buffer.link_write_ready = link_write_ready;
  assign gold_buffer.link_read_ready = link_read_ready;
  assign gold_buffer.link_resp_valid = link_resp_valid;
  assign gold_buffer.link_resp_next = link_resp_next;
  assign gold_buffer.free_ready = free_ready;
  assign gate_buffer.alloc_ready = alloc_ready;
  assign gate_buffer.alloc_resp_valid = alloc_resp_valid;
  assign gate_buffer.alloc_resp_ok = alloc_resp_ok;
  assign gate_buffer.alloc_resp_handle = alloc_resp_handle;
  assign gate_buffer.write_ready = write_ready;
  assign gate_buffer.read_ready = read_ready;
  assign gate_buffer.read_resp_valid = read_resp_valid;
  assign gate_buffer.read_resp_data = read_resp_data;
  assign gate_buffer.link_write_ready = link_write_ready;
  assign gate_buffer.link_read_ready = link_read_ready;
  assign gate_buffer.link_resp_valid = link_resp_valid;
  assign gate_buffer.link_resp_next = link_resp_next;
  assign gate_buffer.free_ready = free_ready;

  kgw_can_ingress_writer gold (
    .clk(clk),
    .rst_n(rst_n),
    .verdict_push(verdict_push),
    .verdict_data(verdict_data),
    .verdict_pop(gold_out.verdict_pop),
    .verdict_level(gold_out.verdict_level),
    .read_enable(gold_out.read_enable),
    .read_offset(gold_out.read_offset),
    .read_data(read_data),
    .release_valid(gold_out.release_valid),
    .release_words(gold_out.release_words),
    .buffer(gold_buffer),
    .sched_push(gold_out.sched_push),
    .sched_ready(sched_ready),
    .be_push(gold_out.be_push),
    .be_ready(be_ready),
    .packet(gold_out.packet),
    .report_push(gold_out.report_push),
    .report_ready(report_ready),
    .report(gold_out.report)
  );

  kgw_can_ingress_writer_gate gate (
    .clk(clk),
    .rst_n(rst_n),
    .verdict_push(verdict_push),
    .verdict_data(verdict_data),
    .verdict_pop(gate_out.verdict_pop),
    .verdict_level(gate_out.verdict_level),
    .read_enable(gate_out.read_enable),
    .read_offset(gate_out.read_offset),
    .read_data(read_data),
    .release_valid(gate_out.release_valid),
    .release_words(gate_out.release_words),
    .buffer(gate_buffer),
    .sched_push(gate_out.sched_push),
    .sched_ready(sched_ready),
    .be_push(gate_out.be_push),
    .be_ready(be_ready),
    .packet(gate_out.packet),
    .report_push(gate_out.report_push),
    .report_ready(report_ready),
    .report(gate_out.report)
  );

  // Collect the cell port outputs
  assign gold_out.alloc_valid = gold_buffer.alloc_valid;
  assign gold_out.alloc_account = gold_buffer.alloc_account;
  assign gold_out.write_valid = gold_buffer.write_valid;
  assign gold_out.write_handle = gold_buffer.write_handle;
  assign gold_out.write_data = gold_buffer.write_data;
  assign gold_out.read_valid = gold_buffer.read_valid;
  assign gold_out.read_handle = gold_buffer.read_handle;
  assign gold_out.link_write_valid = gold_buffer.link_write_valid;
  assign gold_out.link_write_handle = gold_buffer.link_write_handle;
  assign gold_out.link_write_next = gold_buffer.link_write_next;
  assign gold_out.link_read_valid = gold_buffer.link_read_valid;
  assign gold_out.link_read_handle = gold_buffer.link_read_handle;
  assign gold_out.free_valid = gold_buffer.free_valid;
  assign gold_out.free_handle = gold_buffer.free_handle;
  assign gate_out.alloc_valid = gate_buffer.alloc_valid;
  assign gate_out.alloc_account = gate_buffer.alloc_account;
  assign gate_out.write_valid = gate_buffer.write_valid;
  assign gate_out.write_handle = gate_buffer.write_handle;
  assign gate_out.write_data = gate_buffer.write_data;
  assign gate_out.read_valid = gate_buffer.read_valid;
  assign gate_out.read_handle = gate_buffer.read_handle;
  assign gate_out.link_write_valid = gate_buffer.link_write_valid;
  assign gate_out.link_write_handle = gate_buffer.link_write_handle;
  assign gate_out.link_write_next = gate_buffer.link_write_next;
  assign gate_out.link_read_valid = gate_buffer.link_read_valid;
  assign gate_out.link_read_handle = gate_buffer.link_read_handle;
  assign gate_out.free_valid = gate_buffer.free_valid;
  assign gate_out.free_handle = gate_buffer.free_handle;

  // Mark the first clock of the proof
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Start both copies from the same state, whatever it is, and reset them in the first clock
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (gold.state == gate.state);
      assume (gold.read_count == gate.read_count);
      assume (gold.capture_count == gate.capture_count);
      assume (gold.capture_valid == gate.capture_valid);
      assume (gold.copies_left == gate.copies_left);
      assume (gold.issued == gate.issued);
      assume (gold.received == gate.received);
      assume (gold.ok_mask == gate.ok_mask);
      assume (gold.write_pending == gate.write_pending);
      assume (gold.refused == gate.refused);
      assume (gold.copy_stream == gate.copy_stream);
      assume (gold.copy_channel == gate.copy_channel);
      assume (gold.handles == gate.handles);
      assume (gold.current == gate.current);
      assume (gold.capture_index == gate.capture_index);
      assume (gold.record == gate.record);
      assume (gold.u_verdicts.write_ptr == gate.u_verdicts.write_ptr);
      assume (gold.u_verdicts.read_ptr == gate.u_verdicts.read_ptr);
      assume (gold.u_verdicts.count == gate.u_verdicts.count);
      assume (gold.u_verdicts.in_ready == gate.u_verdicts.in_ready);
      assume (gold.u_verdicts.out_valid == gate.u_verdicts.out_valid);
      for (int entry = 0; entry < VERDICT_DEPTH; entry++) begin
        assume (gold.u_verdicts.storage[entry] == gate.u_verdicts.storage[entry]);
      end
    end
  end

  // Outputs agree in every clock after reset
  always_comb begin
    if (started) begin
      assert (gold_out == gate_out);
    end
  end

  // Registers agree too, but for the copy channel while the stream copy is under way.
  // These make the claim inductive, so that an induction engine can close it.
  always_comb begin
    if (started) begin
      assert (gold.state == gate.state);
      assert (gold.read_count == gate.read_count);
      assert (gold.capture_count == gate.capture_count);
      assert (gold.capture_valid == gate.capture_valid);
      assert (gold.copies_left == gate.copies_left);
      assert (gold.issued == gate.issued);
      assert (gold.received == gate.received);
      assert (gold.ok_mask == gate.ok_mask);
      assert (gold.write_pending == gate.write_pending);
      assert (gold.refused == gate.refused);
      assert (gold.copy_stream == gate.copy_stream);
      assert (gold.handles == gate.handles);
      assert (gold.current == gate.current);
      assert (gold.capture_index == gate.capture_index);
      assert (gold.record == gate.record);
      assert (gold.u_verdicts.write_ptr == gate.u_verdicts.write_ptr);
      assert (gold.u_verdicts.read_ptr == gate.u_verdicts.read_ptr);
      assert (gold.u_verdicts.count == gate.u_verdicts.count);
      assert (gold.u_verdicts.in_ready == gate.u_verdicts.in_ready);
      assert (gold.u_verdicts.out_valid == gate.u_verdicts.out_valid);
      assert (gold.copy_stream || gold.copy_channel == gate.copy_channel);
      for (int entry = 0; entry < VERDICT_DEPTH; entry++) begin
        assert (gold.u_verdicts.storage[entry] == gate.u_verdicts.storage[entry]);
      end
    end
  end

endmodule
