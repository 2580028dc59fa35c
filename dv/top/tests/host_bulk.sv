// Host bulk traffic to both ports

// One random frame, or a faulty one when fault is not 0
function automatic kgw_ref_host_pkg::ref_host_frame host_bulk_frame(int fault);
  int ports = $urandom_range(3, 1);
  int tc = $urandom_range(7, 0);
  int length = ($urandom_range(9, 0) == 0) ? $urandom_range(1522, 14) : $urandom_range(300, 14);
  bit stamped = ($urandom_range(3, 0) == 0);
  kgw_ref_host_pkg::ref_host_frame frame;
  frame = host_frame(ports, tc, length, stamped, 8'(host_serial));
  case (fault)
    1: frame.header[3:0] = 4'h2;
    2: frame.header[5:4] = 2'b00;
    3: frame.tlast_on_header = 1'b1;
    4: begin
      frame.keep_override = 1'b1;
      frame.last_keep = 4'h5;
    end
    5: begin
      frame.keep_override = 1'b1;
      frame.last_keep = 4'h0;
    end
    6: frame.data = host_payload(frame.serial, ports, 13);
    7: frame.data = host_payload(frame.serial, ports, 1523);
    8: begin
      frame.header[5:4] = 2'b11;
      frame.header[10:8] = 3'd2;
      frame.data = host_payload(frame.serial, 3, 250);
    end
    default: ;
  endcase
  return frame;
endfunction

task automatic test_host_bulk();
  int frames = 160;
  int refused = 0;
  kgw_ref_host_pkg::ref_host_frame frame;
  bit [31:0] lost;
  $display("host_bulk: %0d host frames at one beat per clock, with faults, then account refusals", frames);
  host_bring_up();

  // Set the classes. Port A sends 5 express and 6 preemptable and limits class 2 to 200 bytes, and port B
  // sends 3 express.
  host_set_class(0, 5, 1'b1);
  host_set_class(0, 6, 1'b0);
  host_set_class(0, 2, 1'b0, 200);
  host_set_class(1, 3, 1'b1);
  table_commit();
  host_set_latency(0, 0, 100);
  host_set_latency(1, 0, 250);

  // Random frames with every fault, all queued at once
  for (int i = 0; i < frames; i++) begin
    int fault = (i % 5 == 4) ? 1 + (i / 5) % 8 : 0;
    frame = host_bulk_frame(fault);
    void'(host_send(frame));
  end
  $display("host_bulk: %0d frames queued on host_in", frames);
  host_wait_sent();
  host_drain();
  $display("host_bulk: first phase drained, %0d frames on port A and %0d on port B", tx_frames[0][0].size()
           + tx_frames[0][1].size(), tx_frames[1][0].size() + tx_frames[1][1].size());

  // Hold port B's preemptable interface so that every copy keeps its cells in account 256
  u_eth.port[1].set_stall(0, 100);
  host_model.account_checked = 1'b1;
  host_model.account_cells = 0;
  for (int i = 0; i < 26; i++) begin
    frame = host_frame(2, 0, 1500, i % 2, 8'(host_serial));
    if (host_send(frame) != 0) refused++;
    host_wait_sent();
    repeat (300) @(posedge clk);
  end

  // Exactly the rest of the account, then one cell too many
  frame = host_frame(2, 1, 32 * (host_model.account_limit - host_model.account_cells), 1'b1, 8'(host_serial));
  void'(host_send(frame));
  host_wait_sent();
  repeat (300) @(posedge clk);
  frame = host_frame(2, 1, 14, 1'b1, 8'(host_serial));
  if (host_send(frame) != 0) refused++;
  host_wait_sent();
  repeat (300) @(posedge clk);
  $display("host_bulk: %0d frames refused by the model, %0d cells held", refused, host_model.account_cells);
  host_model.account_checked = 1'b0;
  u_eth.port[1].set_stall(0, 0);
  host_drain();

  host_check_ports();
  host_check_reports();
  host_check_counters();
  reg_read(WINDOW_HOST, HOST_TIMESTAMP_LOST, lost);
  if (lost != 0) error($sformatf("host_bulk: %0d timestamp reports lost", lost));
  if (host_out_cut != 0) error($sformatf("host_bulk: %0d messages cut on host_out", host_out_cut));
endtask
