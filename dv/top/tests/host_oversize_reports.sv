// Drop reports of tagged host frames dropped as oversize

task automatic test_host_oversize_reports();
  kgw_ref_host_pkg::ref_host_frame frame;
  int lengths[2] = '{300, 150};
  int classes[2] = '{2, 3};
  bit [31:0] oversize;
  bit [31:0] lost;
  $display("host_oversize_reports: tagged and untagged frames over a class limit of port A, of port B and of one");
  $display("host_oversize_reports: port of two, with frames at the limit and a length drop at host ingress");
  host_bring_up();

  // Limit class 2 of port A to 200 bytes and class 3 of port B to 100 bytes
  host_set_class(0, 2, 1'b0, 200);
  host_set_class(1, 3, 1'b1, 100);
  table_commit();
  host_set_latency(0, 0, 100);
  host_set_latency(1, 0, 250);

  // Send oversize frames to each port alone, then to both ports where only one limit is exceeded
  for (int k = 0; k < 2; k++) begin
    frame = host_frame(1 << k, classes[k], lengths[k], 1'b1, 8'(host_serial));
    void'(host_send(frame));
    frame = host_frame(3, classes[k], lengths[k], 1'b1, 8'(host_serial));
    void'(host_send(frame));
    frame = host_frame(3, classes[k], lengths[k], 1'b0, 8'(host_serial));
    void'(host_send(frame));
  end

  // Send frames exactly at each limit, a tagged length drop and a run of oversize drops back to back
  frame = host_frame(1, 2, 200, 1'b1, 8'(host_serial));
  void'(host_send(frame));
  frame = host_frame(2, 3, 100, 1'b1, 8'(host_serial));
  void'(host_send(frame));
  frame = host_frame(3, 2, 13, 1'b1, 8'(host_serial));
  void'(host_send(frame));
  for (int i = 0; i < 6; i++) begin
    frame = host_frame(3, classes[i % 2], 400, 1'b1, 8'(host_serial));
    void'(host_send(frame));
  end
  $display("host_oversize_reports: frames queued, the model expects %0d oversize drop reports",
           host_model.timestamp_oversize);
  host_wait_sent();
  host_drain();

  host_check_ports();
  host_check_reports();
  host_check_counters();

  // Check that the test made the drops it counts on, which host_check_counters compared
  reg_read(WINDOW_HOST, HOST_TIMESTAMP_OVERSIZE, oversize);
  reg_read(WINDOW_HOST, HOST_TIMESTAMP_LOST, lost);
  $display("host_oversize_reports: TIMESTAMP_OVERSIZE %0d, model %0d, TIMESTAMP_LOST %0d", oversize,
           host_model.timestamp_oversize, lost);
  if (host_model.timestamp_oversize != 10) begin
    error($sformatf("host_oversize_reports: the model expects %0d oversize drop reports, the test makes 10",
                    host_model.timestamp_oversize));
  end
  if (lost != 0) error($sformatf("host_oversize_reports: %0d timestamp reports lost", lost));
endtask
